# Routed nets and worst paths per corner

# Count the signal nets that connect two pins or more, and those with a wire
set needed 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr needed
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
set nets_file [open [file join $::env(REPORTS_DIR) 6_routed_nets.rpt] w]
puts $nets_file "signal nets $needed routed $routed"
close $nets_file

# Write the worst setup and hold path of each corner
foreach name [sta::scenes] {
  report_checks -scenes $name -path_delay max -group_path_count 1 -format full -digits 1 \
    > [file join $::env(REPORTS_DIR) 6_setup_$name.rpt]
  report_checks -scenes $name -path_delay min -group_path_count 1 -format full -digits 1 \
    > [file join $::env(REPORTS_DIR) 6_hold_$name.rpt]
}
