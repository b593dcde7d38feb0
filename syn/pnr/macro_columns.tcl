# Macros in two columns along the left and right core edges, pins facing the core
#
# The ASAP7 register files carry every pin on one edge, 96 or 144 nm apart.
# When the macro placer turns that edge towards the core boundary or another
# macro, all of those pins must escape through the halo, and the router
# leaves shorts and spacing faults there. So we place the macros ourselves,
# stacked bottom-up, the left column mirrored so that both columns face inward.
# Stacked macros share one halo, since no pin faces up or down.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {round($halo_x * $dbu)}]
set gap_y [expr {round($halo_y * $dbu)}]

# M4 tracks that the pins must sit on (make_tracks of the platform)
set track_offset [expr {round(0.012 * $dbu)}]
set track_pitch [expr {round(0.048 * $dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# Lowest pin centre of a placed macro
proc pin_low_y {inst} {
  set lowest {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set centre [expr {([$box yMin] + [$box yMax]) / 2}]
    if {$lowest eq "" || $centre < $lowest} {
      set lowest $centre
    }
  }
  return $lowest
}

set columns [list \
  [list MY [expr {[$core xMin] + $gap_x}] left] \
  [list R0 [expr {[$core xMax] - $gap_x}] right]]
set column 0
set y [expr {[$core yMin] + $gap_y}]

foreach inst $macros {
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  if {$y + $height + $gap_y > [$core yMax]} {
    incr column
    set y [expr {[$core yMin] + $gap_y}]
  }
  if {$column >= [llength $columns]} {
    error "macro_columns: [llength $macros] macros do not fit in two columns of the core"
  }
  lassign [lindex $columns $column] orient edge side
  set x [expr {$side eq "left" ? $edge : $edge - $width}]

  # Place with the lower left corner at (x, y), then move up onto the next M4 track
  $inst setPlacementStatus PLACED
  $inst setOrient $orient
  $inst setLocation $x $y
  set box [$inst getBBox]
  set dx [expr {$x - [$box xMin]}]
  set dy [expr {$y - [$box yMin]}]
  set off [expr {([pin_low_y $inst] + $dy - $track_offset) % $track_pitch}]
  if {$off != 0} {
    incr dy [expr {$track_pitch - $off}]
  }
  lassign [$inst getLocation] origin_x origin_y
  $inst setLocation [expr {$origin_x + $dx}] [expr {$origin_y + $dy}]
  $inst setPlacementStatus FIRM

  set box [$inst getBBox]
  puts [format "macro_columns: %s %s at %.3f %.3f" [$inst getName] $orient \
    [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}]]
  set y [expr {[$box yMax] + $gap_y}]
}
