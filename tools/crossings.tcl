# Crossing times between kept units

# Read the settings
foreach name {TOP NETLIST SDC PORTS OUT LIBS} {
  if {![info exists ::env(CROSSINGS_$name)]} {
    error "crossings: CROSSINGS_$name is not set"
  }
}
set top $::env(CROSSINGS_TOP)

# Read the netlists of the top and its units, and the constraints of the top
foreach lib $::env(CROSSINGS_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(CROSSINGS_NETLIST) {
  puts "crossings: $top: reading $netlist"
  read_verilog $netlist
}
link_design $top
read_sdc $::env(CROSSINGS_SDC)

# Take the worst of the rising and falling edge, and mark a pin that no path
# crosses
proc edge_time {pin kind pick} {
  set times {}
  foreach edge {rise fall} {
    set time [get_property $pin ${kind}_max_$edge]
    if {[string is double -strict $time] && abs($time) < 1e29} {
      lappend times $time
    }
  }
  if {[llength $times] == 0} {
    return ""
  }
  return [tcl::mathfunc::$pick {*}$times]
}

# Find the cell pin or top port that drives a unit pin. The timer gives a
# unit pin the arrival of its net but not the required time of the loads
# inside the unit, so the required time is read at the driver, which is
# told from the other outputs of its cell by its arrival.
proc driver_of {pin arrival} {
  foreach source [get_fanin -to $pin -pin_levels 1] {
    if {[get_property $source is_hierarchical]} {
      continue
    }
    set time [edge_time $source arrival max]
    if {$time ne "" && abs($time - $arrival) < 0.01} {
      return $source
    }
  }
  return ""
}

# Time every bit of every listed unit port. A line of the ports file names
# the port as a pin of the unit's instance (u_ftq/enq_i) and gives its width.
set channel [open $::env(CROSSINGS_PORTS)]
set ports [split [string trim [read $channel]] \n]
close $channel
set out [open $::env(CROSSINGS_OUT) w]
puts $out "# port\tbit\tnet\tarrival_ps\trequired_ps"
set counts [dict create timed 0 untimed 0 absent 0]
set done 0
foreach line $ports {
  lassign [split $line \t] port width
  for {set index 0} {$index < $width} {incr index} {
    set pin [get_pins -quiet "$port\[$index\]"]
    if {[llength $pin] == 0 && $width == 1} {
      set pin [get_pins -quiet $port]
    }
    if {[llength $pin] != 1} {
      dict incr counts absent
      puts $out [join [list $port $index - absent] \t]
      continue
    }
    set net [get_full_name [get_nets -of_objects $pin]]
    set arrival [edge_time $pin arrival max]
    set required ""
    if {$arrival ne ""} {
      set driver [driver_of $pin $arrival]
      if {$driver eq ""} {
        error "crossings: no driver of $port\[$index\] arrives at $arrival ps"
      }
      set required [edge_time $driver required min]
    }
    if {$arrival eq "" || $required eq ""} {
      dict incr counts untimed
      puts $out [join [list $port $index $net untimed] \t]
      continue
    }
    dict incr counts timed
    puts $out [join [list $port $index $net [format %.1f $arrival] [format %.1f $required]] \t]
  }
  incr done
  if {$done % 20 == 0} {
    puts "crossings: $top: $done of [llength $ports] ports"
  }
}
close $out
puts "crossings: $top: [dict get $counts timed] bits timed, [dict get $counts untimed] untimed,\
  [dict get $counts absent] absent, figures in $::env(CROSSINGS_OUT)"
