# Timing constraints of rbl_top, in picoseconds

set clock_period 122070
set input_max [expr {0.30 * $clock_period}]
set input_min 100
set output_max [expr {0.30 * $clock_period}]
set output_min 100

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 500 [get_clocks clk]
set_clock_uncertainty -hold 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_load 5 [all_outputs]
