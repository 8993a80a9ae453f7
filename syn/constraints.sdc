# Timing constraints of rbl_top, in picoseconds

set clock_period 122070
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 500 [get_clocks clk]
set_clock_uncertainty -hold 50 [get_clocks clk]

# Time every port against a register on the same clock tree, with 30 % of the cycle for the
# logic and wiring outside. The minimum delays are its 30 ps clock-to-output and 10 ps hold, and
# the 50 ps hold uncertainty covers the skew between it and the flops of the block.
set io_max [expr {0.30 * $clock_period}]
set input_min 30
set output_min -10

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_load 5 [all_outputs]
