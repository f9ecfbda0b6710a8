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

# Give the ideal clock the insertion delay of a unit's clock tree at the slow
# corner, and time the minimum delays against the shorter tree of the fast
# corner. A unit laid out alone then times its ports against a neighbour
# whose registers sit behind a tree like its own, as they do in the chip.
# Clock tree synthesis replaces the ideal latency with the real tree.
set tree_latency 100
set tree_latency_fast 60
set_clock_latency $tree_latency [get_clocks core_clock]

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

# Port budgets
# Every path between units is cut at a boundary time, the time after the
# launching clock edge by which the data must be at the port. syn/budgets.tsv
# gives it for every port of every unit and of the top. The receiving unit
# takes the boundary time as its input delay, and the driving unit gets the
# rest of the period, less the setup uncertainty, as its output delay. The two
# budgets of a crossing add up to the period less the uncertainty, so both
# units pass only if the path in the top can. The boundary time comes from the
# worst path through the net in the synthesized top, scaled to its required
# time, so that each side keeps the share of the slack that its logic takes of
# the path (syn/budgets.py). The minimum boundary time is the shortest
# clock-to-output of a register at the fast corner, and it splits hold in the
# same way. Both times count from a register behind its clock tree, so the
# tree latency is added to them and the delays are given as including it.
set channel [open [file join $syn_dir budgets.tsv]]
set budget_rows [split [read $channel] \n]
close $channel

set constrained {}
foreach row $budget_rows {
  if {$row eq "" || [string index $row 0] eq "#"} {
    continue
  }
  lassign [split $row \t] unit port boundary_max boundary_min
  if {$unit ne $design} {
    continue
  }
  set pins [get_ports -quiet [list $port "$port\[*"]]
  if {[llength $pins] == 0} {
    continue
  }
  lappend constrained $port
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
  set name [regsub {\[.*$} [get_full_name $port] ""]
  if {$name ne $clock_port && $name ni $constrained} {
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
