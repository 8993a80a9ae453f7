# Timing constraints of one Roblin-ECG unit, in picoseconds

set clock_period 122070
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 500 [get_clocks clk]
set_clock_uncertainty -hold 50 [get_clocks clk]

# Give the neighbouring unit and the top-level wiring 30 % of the cycle on each side
set io_max [expr {0.30 * $clock_period}]

# Refer the port delays to the clock pin of one flop of the unit. The neighbouring register sits
# on the same tree, so its clock arrives with the same latency at each corner once the clock is
# propagated, and the minimum delays are then only its 30 ps clock-to-output and 10 ps hold.
# OpenSTA keeps one reference pin per port and clock, so the maximum delays move with the minimum
# ones. Their value stays 30 % of the cycle. The 50 ps hold uncertainty covers the skew between
# the reference flop and the neighbouring register.
set reference ""
foreach pin [all_registers -clock_pins] {
  if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
if {$reference eq ""} {
  error "no flop to refer the port delays to"
}
set input_min 30
set output_min -10

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $io_max -reference_pin $reference $inputs
set_input_delay -clock clk -min $input_min -reference_pin $reference $inputs
set_output_delay -clock clk -max $io_max -reference_pin $reference [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 5 [all_outputs]
