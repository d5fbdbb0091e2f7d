# times in picoseconds
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# a unit may use 40 % of the period between a data port and its registers,
# so a path from one unit into another keeps 20 % for the wires between them
set port_delay [expr {0.6 * $clock_period}]

# rst_ni is released by a flop of the system on the clock edge, so it takes
# the data inputs' delays, which times recovery and removal at every flop and
# the paths from the reset through the ready gates to the outputs
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]

set_input_delay -max $port_delay -clock clk $inputs
set_output_delay -max $port_delay -clock clk $outputs

# an output must hold until 150 ps after the edge, 100 ps plus the hold
# uncertainty, and an input is taken to hold as long, which stands for the
# clock tree of the unit that sends it
set_input_delay -min 150 -clock clk $inputs
set_output_delay -min -100 -clock clk $outputs

# configuration ports come straight from flops and must leave the unit within
# 20 % of the period, as a flop held to 150 ps at BC reaches about 340 ps at
# WC, and arrive by 25 %
set config_inputs [get_ports -quiet cfg*_i]
if {[llength $config_inputs] > 0} {
  set_input_delay -max [expr {0.25 * $clock_period}] -clock clk $config_inputs
}
set config_outputs [get_ports -quiet cfg*_o]
if {[llength $config_outputs] > 0} {
  set_output_delay -max [expr {0.8 * $clock_period}] -clock clk $config_outputs
}

# a path straight through a unit, such as a ready that steers a valid, gets
# 35 % of the period from either kind of input; the sum of two units does not
# cover a chain through such a path, which only the assembled design can time
set data_inputs $inputs
foreach port $config_inputs {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set_max_delay [expr {1.55 * $clock_period}] -from $data_inputs -to $outputs
if {[llength $config_inputs] > 0} {
  set_max_delay [expr {1.2 * $clock_period}] -from $config_inputs -to $outputs
}

# the temperature code enters through its own synchronizer
set temp_rate [get_ports -quiet temp_rate_i*]
if {[llength $temp_rate] > 0} {
  set_false_path -from $temp_rate
}
