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

# Report the clock tree latency at each corner, from the earliest to the
# latest register
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -corner $corner -digits 1
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $text -> earliest latest]} {
    set earliest unread
    set latest unread
  }
  puts "pnr: $corner clock latency $earliest to $latest ps"
  puts $summary "$corner clock latency\t$earliest $latest"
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
