# Slow-corner timing of the synthesized netlist

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design rbl_top
read_sdc $::env(RBL_ROOT)/syn/constraints.sdc

# Time data pins only, because the reset tree is not buffered before placement
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -to [concat [all_registers -data_pins] [all_outputs]] -format full_clock_expanded
report_checks -path_delay min -group_path_count 1 \
  -to [concat [all_registers -data_pins] [all_outputs]]
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
