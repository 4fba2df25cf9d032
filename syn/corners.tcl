# Setup and hold at each corner, and the nets that the router left open, for check_layout.py.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set report [open $corner_report w]

# SLACK UNDER THE FLOW'S LATENCY
# The virtual clock of the port delays follows the unit's tree with one latency for all corners,
# its early value from the fast corner and its late one from the slow corner.
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "spanning %s setup %.2f hold %.2f" $corner $setup $hold]
}

# SLACK BY CORNER
# A neighbour's tree is as fast or as slow as this one at the same corner, so each corner is
# timed again with the virtual clock at that corner's earliest and latest register clock arrival.
# The hook that sources this file has the virtual clock stop following the tree first.
foreach corner $::env(CORNERS) {
  set latency_file $::env(REPORTS_DIR)/6_latency_$corner.rpt
  report_clock_latency -clock clk_i -corner $corner > $latency_file
  set file [open $latency_file]
  set text [read $file]
  close $file
  if {![regexp {rise -> rise.*?\n\s*-+\n\s*([0-9.]+)\s+([0-9.]+) latency} $text -> early late]} {
    puts $report "corner $corner: no register clock arrival in $latency_file"
    continue
  }
  set_clock_latency -source -early $early [get_clocks clk_io]
  set_clock_latency -source -late $late [get_clocks clk_io]
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.2f hold %.2f latency %.2f %.2f" $corner $setup $hold $early $late]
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
