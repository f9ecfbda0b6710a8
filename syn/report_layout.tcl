# Layout sign-off figures

set summary [open $::env(REPORTS_DIR)/signoff.txt w]

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {side check} {max setup min hold} {
    set slack [worst_slack -$side -corner $corner]
    # Mark a corner with no timed path, so the check fails on it
    if {abs($slack) >= 1e29} {
      set slack untimed
    } else {
      set slack [format %.1f $slack]
    }
    puts "pnr: $corner $check slack $slack ps"
    puts $summary "$corner $check slack\t$slack"
  }
}

# Count signal nets that have no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts "pnr: $unrouted_nets of $signal_nets signal nets unrouted"
puts $summary "unrouted nets\t$unrouted_nets"
close $summary
