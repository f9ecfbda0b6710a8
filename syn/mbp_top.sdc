# Maracay-BPU timing constraints

set clock_period 2500
set clock_port clk_i

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Setup keeps 50 ps for clock jitter and for the error of the layout's own
# extraction against sign-off. Hold is checked on one clock edge, so jitter
# does not count there, and after clock tree synthesis the skew is timed
# itself. Hold keeps 10 ps for extraction error alone, because a larger hold
# margin makes the layout buffer every short register-to-register path.
set setup_uncertainty 50
set hold_uncertainty 10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# Find the block
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}
if {[info exists ::env(SDC_FILE)]} {
  set syn_dir [file dirname $::env(SDC_FILE)]
} else {
  set syn_dir [file dirname [info script]]
}

proc read_rows {path} {
  set channel [open $path]
  set rows {}
  foreach row [split [read $channel] \n] {
    if {$row ne "" && [string index $row 0] ne "#"} {
      lappend rows [split $row \t]
    }
  }
  close $channel
  return $rows
}

# Clock tree latency
# Give the ideal clock the insertion delay of the block's own clock tree at
# the slow corner, and time the minimum delays against its tree at the fast
# corner. A unit laid out alone then times its ports against neighbours whose
# registers sit behind a tree like its own, as the clock tree of the chip
# balances them. syn/clock_trees.tsv gives each block the middle of its tree,
# between its earliest and latest register, as its layout measured it. Clock
# tree synthesis replaces the ideal latency with the real tree.
set tree_latency ""
foreach row [read_rows [file join $syn_dir clock_trees.tsv]] {
  lassign $row unit slow fast
  if {$unit eq $design} {
    set tree_latency $slow
    set tree_latency_fast $fast
  }
}
if {$tree_latency eq ""} {
  error "budgets: $design has no row in clock_trees.tsv"
}
set_clock_latency $tree_latency [get_clocks core_clock]

# Port budgets
# Every path between units is cut at a boundary time, the time after the
# launching clock edge by which the data must be at the port. syn/budgets.tsv
# gives it for every bit of every unit port, in runs of bits that share it,
# and for every port of the top. The receiving unit takes the boundary time
# as its input delay, and the driving unit gets the rest of the period, less
# the setup uncertainty, as its output delay. The two budgets of a crossing
# add up to the period less the uncertainty.
#
# The times are placed along whole paths (syn/budgets.py). A path from a
# register to a register holds one segment in each unit on its way: the
# driver from its register to its output, each unit that the path runs
# through from an input to an output, and the receiver from its input to its
# register. Every unit is timed alone for its segments, and each input bit is
# paired with the output bits whose fan-in holds it. Each segment keeps a
# floor of 150 ps and its logic times one scale for the path, the scale at
# which the worst path through the bit just fits the period. A path through a
# unit so gets its own share of the period, with the floor for the logic
# inside, and when every unit meets its budgets the path meets the clock in
# the top. A bit on no path carries a constant or is not read on the other
# side. Its receiver has the data at the clock edge, and its driver keeps all
# of the period but the floor, or more where a path through the driver
# reaches the bit later with its own floor and logic.
#
# The floor is there because the layout buffers a unit's input paths for hold
# and puts a buffer at its ports. The buffers added about 50 ps to an input of
# mbp_ctrl, and the path from start_i to walk_read_o of mbp_vpc, with 50 ps of
# logic, took about 100 ps in layout.
#
# A receiver whose input bit reaches a macro pin, or 64 registers or more,
# keeps a floor of 300 ps instead, because the layout spreads that net over a
# buffer tree and long wires. The training write into the macros of mbp_btb
# and the FTQ entry into the record array of mbp_mpt took 76 ps and 24 ps more
# in layout than their budgets of 283 ps and 370 ps, which held the 150 ps
# floor.
#
# The minimum boundary time is the shortest clock-to-output of a register at
# the fast corner, and it splits hold in the same way. Both times count from
# a register behind its clock tree, so the tree latency is added to them and
# the delays are given as including it.
set constrained [dict create]
foreach row [read_rows [file join $syn_dir budgets.tsv]] {
  lassign $row unit port bits boundary_max boundary_min
  if {$unit ne $design} {
    continue
  }
  if {$bits eq "-"} {
    set pins [get_ports -quiet [list $port "$port\[*"]]
  } else {
    lassign [split $bits :] high low
    set pins {}
    for {set index $low} {$index <= $high} {incr index} {
      lappend pins {*}[get_ports -quiet "$port\[$index\]"]
    }
    if {[llength $pins] == 0 && $high == 0} {
      set pins [get_ports -quiet $port]
    }
  }
  if {[llength $pins] == 0} {
    continue
  }
  foreach pin $pins {
    dict set constrained [get_full_name $pin] 1
  }
  if {[string match *_o $port]} {
    set_output_delay -clock core_clock -network_latency_included -max \
      [expr {$clock_period - $setup_uncertainty - $boundary_max - $tree_latency}] $pins
    set_output_delay -clock core_clock -network_latency_included -min \
      [expr {$hold_uncertainty - $boundary_min - $tree_latency_fast}] $pins
  } else {
    set_input_delay -clock core_clock -network_latency_included -max [expr {$boundary_max + $tree_latency}] $pins
    set_input_delay -clock core_clock -network_latency_included -min [expr {$boundary_min + $tree_latency_fast}] $pins
  }
}

# Refuse a port without a budget
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[regsub {\[.*$} $name ""] ne $clock_port && ![dict exists $constrained $name]} {
    error "budgets: port $name of $design has no row in budgets.tsv"
  }
}

# The reset vector is static while the block is out of reset, so it is not
# timed.
set static_inputs [get_ports -quiet reset_pc_i*]
if {[llength $static_inputs] > 0} {
  set_false_path -from $static_inputs
}

# The asynchronous reset is released synchronously outside the block. Its net
# is unbuffered until placement, so it is not timed in synthesis, and the
# layout flow takes this exception off again before clock tree synthesis
# (syn/time_reset.tcl).
set reset_inputs [get_ports -quiet rst_ni]
if {[llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}

# Model the neighbours
set_load 2.0 [all_outputs]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
