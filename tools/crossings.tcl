# Segment times of the units

# Read the settings
foreach name {UNITS NETLIST SDC OUT LIBS} {
  if {![info exists ::env(CROSSINGS_$name)]} {
    error "crossings: CROSSINGS_$name is not set"
  }
}

# Read the libraries
foreach lib $::env(CROSSINGS_LIBS) {
  read_liberty $lib
}

# Take the worst of the rising and falling edge, or nothing where no path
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

# Unit segments
# Each unit is timed alone under its own constraints, and its port delays are
# then moved far from the clock edge so that each kind of path stands apart
# from the others: paths from the unit's registers to its outputs, from its
# inputs to its registers, and through the unit from an input to an output.
# A through delay is bounded by the worst path from the input's port to the
# output and from the input to the output's port, and an input is paired only
# with the outputs whose fan-in holds it.
set far 100000.0

# Split a port bit name into its port and bit
proc port_bit {name} {
  if {[regexp {^(.*)\[(\d+)\]$} $name -> port index]} {
    return [list $port $index]
  }
  return [list $name 0]
}

# Group the data ports of the linked unit by port name
proc port_groups {ports} {
  set groups [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in {clk_i rst_ni}} {
      continue
    }
    dict lappend groups [lindex [port_bit $name] 0] $port
  }
  return $groups
}

set out [open $::env(CROSSINGS_OUT) w]
puts $out "# kind\tunit\tport\tbit\tfigures (ps)"
foreach block $::env(CROSSINGS_UNITS) {
  set netlist [lsearch -inline $::env(CROSSINGS_NETLIST) */$block.v]
  if {$netlist eq ""} {
    error "crossings: $block: no netlist"
  }
  puts "crossings: $block: timing its segments alone from $netlist"
  read_verilog $netlist
  link_design $block
  read_sdc $::env(CROSSINGS_SDC)
  set unit $block
  set inputs [port_groups [all_inputs -no_clocks]]
  set outputs [port_groups [all_outputs]]
  set all_in [concat {*}[dict values $inputs]]
  set all_out [concat {*}[dict values $outputs]]

  # Take the clock tree latency that the constraints gave the unit. They run in
  # the global scope, and their names would otherwise overwrite those of this
  # loop.
  if {![info exists ::tree_latency]} {
    error "crossings: $unit: the constraints set no clock tree latency"
  }
  set latency $::tree_latency
  puts $out [join [list latency $unit - - [format %.1f $latency]] \t]

  # Paths that start or end at registers
  set_input_delay -clock core_clock -network_latency_included -$far $all_in
  set_output_delay -clock core_clock -network_latency_included -$far $all_out
  set drive [dict create]
  foreach port $all_in {
    set name [get_full_name $port]
    set arrival [edge_time $port arrival max]
    dict set drive $name [expr {$arrival eq "" ? 0.0 : $arrival + $far}]
    set required [edge_time $port required min]
    if {$required ne "" && $required < $far / 2} {
      set registers 0
      set macros 0
      foreach end [get_fanout -from $port -endpoints_only -flat] {
        if {[get_property $end is_port]} {
          continue
        }
        # Tell a macro from a standard cell by its name, because the
        # macros are read from Liberty alone, without the LEF that marks
        # them as blocks
        set cell [get_cells -of_objects $end]
        if {![string match *_ASAP7_* [get_property $cell ref_name]]} {
          incr macros
        } elseif {[get_property $cell is_sequential]} {
          incr registers
        }
      }
      # Give the latest boundary time that the unit's registers accept
      set receiver [expr {$required - $latency - [dict get $drive $name]}]
      puts $out [join [list capture $unit {*}[port_bit $name] [format %.1f $receiver] $registers $macros] \t]
    }
  }
  foreach port $all_out {
    set arrival [edge_time $port arrival max]
    if {$arrival ne "" && $arrival > -$far / 2} {
      puts $out [join [list launch $unit {*}[port_bit [get_full_name $port]] [format %.1f [expr {$arrival - $latency}]]] \t]
    }
  }

  # Through paths from each input port to every output bit
  set reach [dict create]
  dict for {group ports} $inputs {
    set_input_delay -clock core_clock -network_latency_included $far $ports
    foreach port $all_out {
      set arrival [edge_time $port arrival max]
      if {$arrival ne "" && $arrival > $far / 2} {
        dict set reach $group [get_full_name $port] [expr {$arrival - $far}]
      }
    }
    set_input_delay -clock core_clock -network_latency_included -$far $ports
  }

  # Through paths from every input bit to each output port
  set source [dict create]
  dict for {group ports} $outputs {
    set_output_delay -clock core_clock -network_latency_included $far $ports
    set ends {}
    foreach port $ports {
      set required [edge_time $port required min]
      if {$required ne ""} {
        lappend ends $required
      }
    }
    if {[llength $ends] > 0} {
      set end [tcl::mathfunc::min {*}$ends]
      foreach port $all_in {
        set required [edge_time $port required min]
        if {$required ne "" && $required < -$far / 2} {
          set name [get_full_name $port]
          dict set source $group $name [expr {$end - $required + [dict get $drive $name]}]
        }
      }
    }
    set_output_delay -clock core_clock -network_latency_included -$far $ports
  }

  # Pair each output bit with the input bits in its fan-in
  set pairs 0
  foreach port $all_out {
    set name [get_full_name $port]
    set out_group [lindex [port_bit $name] 0]
    if {![dict exists $source $out_group]} {
      continue
    }
    foreach start [get_fanin -to $port -startpoints_only -flat] {
      if {![get_property $start is_port] || [get_property $start direction] ne "input"} {
        continue
      }
      set start_name [get_full_name $start]
      set in_group [lindex [port_bit $start_name] 0]
      if {![dict exists $reach $in_group $name] || ![dict exists $source $out_group $start_name]} {
        continue
      }
      set delay [expr {min([dict get $reach $in_group $name], [dict get $source $out_group $start_name])}]
      puts $out [join [list through $unit {*}[port_bit $start_name] {*}[port_bit $name] [format %.1f $delay]] \t]
      incr pairs
    }
  }
  puts "crossings: $unit: $pairs through pairs"
}
close $out
puts "crossings: segments of [llength $::env(CROSSINGS_UNITS)] units in $::env(CROSSINGS_OUT)"
