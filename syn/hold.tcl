# Hold repair of the synthesized netlist at both corners

set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_2048x39.lef
read_lef $platform/lef/fakeram7_128x64.lef

source $::env(RBL_ROOT)/syn/read_netlist.tcl

# Insert delay before every hold endpoint that the ideal clock leaves short. Placement is not
# known here, so wires count as zero, and the unit layouts repair hold again after routing.
puts "hold: worst hold slack before repair"
report_worst_slack -min -digits 1
repair_timing -hold -hold_margin 0
puts "hold: worst hold slack after repair"
report_worst_slack -min -digits 1
write_verilog $::env(HOLD_NETLIST)
