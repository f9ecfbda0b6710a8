# Macro pin access

# Move every macro sideways by less than half a track, so that the pins on
# its side edge lie midway between two M5 tracks. Where an M5 track ran
# through such a pin, the router reached it from inside the macro, beside
# the macro's supply rails on M4, and left spacing violations at every pin of
# that edge.
set block [ord::get_db_block]
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]
set origin [lindex $tracks 0]
set step [expr {[lindex $tracks 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find a signal pin on a side edge
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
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
}
