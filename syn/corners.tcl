# Setup and hold at each corner, and the nets that the router left open, for check_layout.py.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set report [open $corner_report w]

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.2f hold %.2f" $corner $setup $hold]
}

# OPEN NETS
# A signal net with two or more pins and no wire was not routed.
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "signal nets [llength [[ord::get_db_block] getNets]]"
puts $report "unrouted nets $open_nets"
close $report
