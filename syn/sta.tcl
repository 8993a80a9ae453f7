# Timing of the synthesized netlist at the slow and fast corners

source $::env(RBL_ROOT)/syn/read_netlist.tcl

# Time data pins only, because the reset tree is not buffered before placement
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach corner {WC BC} {
  puts "sta: corner $corner"
  report_checks -corner $corner -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -to $endpoints -format full_clock_expanded
  report_checks -corner $corner -path_delay min -group_path_count 3 -endpoint_path_count 1 \
    -to $endpoints
  foreach delay {max min} {
    set path [lindex [find_timing_paths -corner $corner -path_delay $delay -to $endpoints] 0]
    puts [format "worst slack %s %s %.1f" $corner $delay [get_property $path slack]]
  }
}
report_tns -digits 1
