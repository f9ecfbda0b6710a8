# Synthesis run

# Read the options
set options [dict create -top "" -f "" -sdc "" -out "" -threads 1 -reset ""]
set libs {}
set kept {}
set boxes {}
set lefs {}
set excluded {}
set dont_use {}
foreach {name value} $argv {
  switch -- $name {
    -lib { lappend libs $value }
    -lef { lappend lefs $value }
    -exclude { lappend excluded $value }
    -keep { lappend kept $value }
    -blackbox { lappend boxes $value }
    -dont_use { lappend dont_use {*}$value }
    default {
      if {![dict exists $options $name]} {
        error "synth: unknown option $name"
      }
      dict set options $name $value
    }
  }
}
foreach name {-top -f -sdc -out} {
  if {[dict get $options $name] eq ""} {
    error "synth: option $name is missing"
  }
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

# Read the file list
proc read_file_list {path excluded} {
  set includes {}
  set sources {}
  set channel [open $path]
  set text [read $channel]
  close $channel
  foreach line [split $text \n] {
    set line [string trim [regsub {(//|#).*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
      lappend includes {*}[split [string trimright $folders +] +]
    } elseif {[string match {[-+]*} $line]} {
      error "synth: $path: option $line is not supported"
    } elseif {$line ni $excluded} {
      lappend sources $line
    }
  }
  return [list $includes $sources]
}
lassign [read_file_list [dict get $options -f] $excluded] includes sources

# Read libraries and sources
puts "synth: $top: reading [llength $libs] Liberty files and [llength $sources] sources"
set_thread_count [dict get $options -threads]
read_liberty -dont_use $dont_use $libs
if {[llength $lefs] > 0} {
  read_lef $lefs
}
if {[llength $kept] > 0} {
  set_keep_hierarchy -in_place {*}$kept
}
set rtl_options [list -top $top]
foreach folder $includes {
  lappend rtl_options -include $folder
}
foreach module $boxes {
  lappend rtl_options -blackbox $module
}
read_rtl {*}$rtl_options $sources
if {[dict get $options -reset] ne ""} {
  set_reset_inputs [dict get $options -reset]
}

# Keep every register in its own polarity, so equivalence checks can pair them.
set_design_rules -same_polarity

# Constrain and build
read_sdc [dict get $options -sdc]
puts "synth: $top: synthesizing"
synthesize -stages $out/stages

# Write the netlist and reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 10 -format end -as_given > $out/paths.txt
report_checks -path_count 10 -as_given > $out/paths_full.txt
report_checks -path_count 4 -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format end -as_given > $out/paths_registers.txt
report_estimate -path_count 4 > $out/estimate.txt

# Summarize
proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}
set results [read_text $out/results.txt]
if {![regexp -line {^cells (\d+)$} $results -> cells]
    || ![regexp -line {^area ([0-9.]+)$} $results -> area]} {
  error "synth: $top: no cell count or area in $out/results.txt"
}

# Stop at the wiring where the units are black boxes, because no path is
# timed then
if {[llength $boxes] > 0} {
  puts [format "synth: %s: %d cells, wiring of %d black boxes written" $top $cells [llength $boxes]]
  exit 0
}
set slack [worst_slack -max -as_given]
if {$slack >= 1e29} {
  error "synth: $top: no path is timed"
}
set slack [format %.1f $slack]
puts [format "synth: %s: %d cells, area %.1f um2, worst setup slack %s ps" $top $cells $area $slack]

set rows {}
foreach line [split [read_text $out/paths.txt] \n] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end path_slack start]} {
    error "synth: $top: cannot parse path line: $line"
  }
  lappend rows [list [format %.1f $path_slack] $start $end]
}
if {[llength $rows] == 0} {
  error "synth: $top: no path in $out/paths.txt"
}
puts "synth: $top: worst paths (slack ps, start, end)"
foreach row $rows {
  puts [format "synth: %s:   %8s  %s  ->  %s" $top {*}$row]
}

# Name the worst path between registers, which the port budgets do not shape
set internal {}
foreach line [split [read_text $out/paths_registers.txt] \n] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end path_slack start]} {
    error "synth: $top: cannot parse path line: $line"
  }
  lappend internal [list [format %.1f $path_slack] $start $end]
}
if {[llength $internal] == 0} {
  puts "synth: $top: no path between registers"
} else {
  puts [format "synth: %s: worst register-to-register path %s ps, %s  ->  %s" $top \
    {*}[lindex $internal 0]]
}

# Record the figures for the summary table
set worst [lindex $rows 0]
set channel [open $out/summary.txt w]
puts $channel [join [list $top $cells [format %.1f $area] $slack [lindex $worst 1] [lindex $worst 2]] \t]
close $channel

