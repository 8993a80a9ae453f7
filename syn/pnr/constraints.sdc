# Timing constraints of one Roblin-ECG unit, in picoseconds

set clock_period 122070
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 500 [get_clocks clk]
set_clock_uncertainty -hold 50 [get_clocks clk]

# Give the neighbouring unit and the top-level wiring 30 % of the cycle on each side
set io_max [expr {0.30 * $clock_period}]

# Place the neighbouring register on the same tree, which reaches a register about 70 ps after the
# ideal edge at the fast corner, with 30 ps clock-to-output and 10 ps hold. The delays are referred
# to the ideal edge because the flow writes out the constraints without reference pins. The tree is
# slower at the slow corner on both sides, so the input minimum is pessimistic there and costs hold
# buffers.
set input_min 100
set output_min -80

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 5 [all_outputs]
