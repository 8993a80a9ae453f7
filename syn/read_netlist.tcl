# Read the synthesized netlist with the slow and fast corner libraries

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(NETLIST)
link_design rbl_top
read_sdc $::env(RBL_ROOT)/syn/constraints.sdc
