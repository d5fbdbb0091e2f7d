# 400 MHz controller clock; times in picoseconds for ASAP7
set clock_period 2500
set io_fraction 0.3

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# the temperature code enters through its own synchronizer
set_false_path -from [get_ports temp_rate_i*]

set_input_delay -max [expr {$clock_period * $io_fraction}] -clock clk $non_clock_inputs
set_input_delay -min 0 -clock clk $non_clock_inputs
set_output_delay -max [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
