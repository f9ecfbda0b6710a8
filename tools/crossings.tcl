# Crossing paths between kept units

# Read the options
set options [dict create -top "" -netlist "" -sdc "" -nets "" -out "" -threads 1]
set libs {}
foreach {name value} $argv {
  switch -- $name {
    -lib { lappend libs $value }
    default {
      if {![dict exists $options $name]} {
        error "crossings: unknown option $name"
      }
      dict set options $name $value
    }
  }
}
foreach name {-top -netlist -sdc -nets -out} {
  if {[dict get $options $name] eq ""} {
    error "crossings: option $name is missing"
  }
}
set top [dict get $options -top]

# Read the netlist as written and its constraints
puts "crossings: $top: reading [dict get $options -netlist]"
set_thread_count [dict get $options -threads]
read_liberty $libs
read_verilog [dict get $options -netlist]
link_design -as_written $top
read_sdc [dict get $options -sdc]

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# Time the worst path through each net between units. A line of the nets
# file names a net and then the ports that drive it. A row of the
# output gives the time at which the path starts, reaches the net and ends,
# and the time required at its end.
proc report_crossings {top nets_file out} {
  set report [file rootname $out].path
  set channel [open $out w]
  puts $channel "# net\tstart_ps\tcrossing_ps\tarrival_ps\trequired_ps\tendpoint"
  set timed 0
  foreach line [split [string trim [read_text $nets_file]] \n] {
    set ports [lassign [split $line \t] net]
    set bits {}
    foreach port $ports {
      lappend bits {*}[get_nets -quiet [list $port "$port\[*"]]
    }
    set handles [dict create]
    foreach bit $bits {
      dict set handles $bit 1
    }
    if {[llength $bits] == 0} {
      puts "crossings: $net: no net of that name"
      puts $channel "$net\tabsent\t\t\t\t"
      continue
    }
    report_checks -through $bits -format full > $report
    set found 0
    set paths 0
    foreach block [lrange [split [regsub -all -line {^Endpoint } [read_text $report] "\x01Endpoint "] \x01] 1 end] {
      incr paths
      set start 0.0
      set first 1
      set crossing ""
      set arrival ""
      set required ""
      set endpoint ""
      foreach line [split $block \n] {
        if {[regexp {^Endpoint ([^,\s]+)} $line -> endpoint]} {
          continue
        }
        # Start at an input's delay, or at a register's clock behind its tree
        if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+(.*)$} $line -> delay time rest] && $first} {
          set first 0
          if {[string match "input delay*" $rest] || [string match "clock latency*" $rest]} {
            set start $time
          } else {
            set start [expr {$time - $delay}]
          }
        }
        if {[regexp {^\s*(-?[0-9.]+)\s+arrival at} $line -> arrival]} {
          continue
        }
        if {[regexp {^\s*(-?[0-9.]+)\s+required} $line -> required]} {
          continue
        }
        # Cross at the output of the cell that drives a bit of the net. A
        # net has several names once the units are flattened, so compare the
        # nets themselves.
        if {$crossing eq "" && [regexp {^\s*-?[0-9.]+\s+(-?[0-9.]+)\s.*\s(\S+)$} $line -> time name]
            && [dict exists $handles [get_nets -quiet $name]]} {
          set crossing $time
        }
      }
      if {$crossing ne "" && $arrival ne "" && $required ne ""} {
        set found 1
        break
      }
    }
    if {$paths == 0} {
      puts "crossings: $net: no timed path, untimed"
      puts $channel "$net\tuntimed\t\t\t\t"
      continue
    }
    if {!$found} {
      error "crossings: $net: the worst path through it does not show the cell that drives it"
    }
    incr timed
    puts "crossings: $net: start $start, at the net $crossing, arrival $arrival, required $required ps"
    puts $channel [join [list $net $start $crossing $arrival $required $endpoint] \t]
  }
  close $channel
  file delete $report
  puts "crossings: $top: $timed nets timed, figures in $out"
}

report_crossings $top [dict get $options -nets] [dict get $options -out]
