# times in picoseconds
set clock_period 2500

# a unit may use 45 % of the period between a port and its registers, so a
# path from one unit into another keeps 10 % for the wires between them
set port_delay [expr {0.55 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_delay -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $port_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# the reset is not buffered before placement, so only data pins are timed
set_false_path -from [get_ports rst_ni]

# the temperature code enters through its own synchronizer
set temp_rate [get_ports -quiet temp_rate_i*]
if {[llength $temp_rate] > 0} {
  set_false_path -from $temp_rate
}
