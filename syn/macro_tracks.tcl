# Macro pin access

# Move every macro sideways by less than half a track, so that the pins on
# its side edge lie midway between two M5 tracks. Where an M5 track ran
# through such a pin, the router reached it from inside the macro, beside
# the macro's supply rails on M4, and left spacing violations at every pin of
# that edge.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set tracks [[$block findTrackGrid $m5] getGridX]
set origin [lindex $tracks 0]
set step [expr {[lindex $tracks 1] - $origin}]
set strip_width [expr {round(0.1 * [$block getDbUnitsPerMicron])}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find a signal pin on a side edge
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin_iterm $iterm
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq "" || [$pin_box dx] > [$pin_box dy]} {
    continue
  }

  # Put the pin centre half a pitch from the nearest track
  set center [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set shift [expr {$step / 2 - ($center - $origin) % $step}]
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_tracks: [$inst getName] moved by $shift database units"

  # Block M5 over a strip 100 nm wide inside the pin edge, so that pins are
  # reached on M4 from outside. The M4 supply rails of the register files
  # start 24 nm inside the pins and some pins sit at a rail's height. A via
  # dropped from the first M5 track inside the edge then shorted the pin's
  # net to the rail, which extraction refused with no router DRC reported.
  set macro_box [$inst getBBox]
  set pin_box [$pin_iterm getBBox]
  if {[$pin_box xMin] == [$macro_box xMin]} {
    set strip_x1 [$pin_box xMax]
    set strip_x2 [expr {$strip_x1 + $strip_width}]
  } else {
    set strip_x2 [$pin_box xMin]
    set strip_x1 [expr {$strip_x2 - $strip_width}]
  }
  odb::dbObstruction_create $block $m5 $strip_x1 [$macro_box yMin] $strip_x2 [$macro_box yMax]
  puts "macro_tracks: [$inst getName] M5 blocked from $strip_x1 to $strip_x2"
}
