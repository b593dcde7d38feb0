# Sign-off figures of the routed block, run after the flow's final report

set block [ord::get_db_block]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.1f hold %.1f" $corner \
    [sta::worst_slack -max -corner $corner] [sta::worst_slack -min -corner $corner]]
}
puts $report "unrouted nets $unrouted"
close $report
