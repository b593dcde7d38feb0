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

# Worst path from one clock to another at one corner, as "slack start end",
# or nothing when no such path is timed
proc worst_crossing {corner} {
  set worst {}
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      if {$launch eq $capture} {
        continue
      }
      set ends [find_timing_paths -from $launch -to $capture -path_delay max -corner $corner \
        -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
      foreach end $ends {
        set slack [get_property $end slack]
        if {$worst eq "" || $slack < [lindex $worst 0]} {
          set worst [list $slack [get_full_name [get_property $end startpoint]] \
            [get_full_name [get_property $end endpoint]]]
        }
      }
    }
  }
  return $worst
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.1f hold %.1f" $corner \
    [sta::worst_slack -max -corner $corner] [sta::worst_slack -min -corner $corner]]
}

# Paths between two clocks are bounded by a delay limit, and their worst slack gets a line of its own
if {[llength [all_clocks]] > 1} {
  foreach corner $::env(CORNERS) {
    set worst [worst_crossing $corner]
    if {$worst ne ""} {
      puts $report [format "crossing %s setup %.1f from %s to %s" $corner {*}$worst]
    }
  }
}
puts $report "unrouted nets $unrouted"
close $report
