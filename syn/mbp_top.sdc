# Maracay-BPU timing constraints

set clock_period 2500
set clock_port clk_i

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clock]

# Split ports by kind
# The same file constrains mbp_top and every unit alone, so ports that only
# the top has are looked up quietly.
set reset_inputs [get_ports -quiet rst_ni]
set static_inputs [get_ports -quiet reset_pc_i*]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

# Give every port separate minimum and maximum delays
set_input_delay -clock core_clock -max [expr {0.40 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock core_clock -max [expr {0.40 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min [expr {0.05 * $clock_period}] [all_outputs]
if {[llength $reset_inputs] > 0} {
  set_input_delay -clock core_clock -max [expr {0.40 * $clock_period}] $reset_inputs
  set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $reset_inputs
}

# The reset vector is static while the block is out of reset, so it is not
# timed.
if {[llength $static_inputs] > 0} {
  set_false_path -from $static_inputs
}

# The asynchronous reset is released synchronously outside the block. Its net
# is unbuffered until placement, so it is not timed in synthesis, and the
# layout flow takes this exception off again before clock tree synthesis
# (syn/time_reset.tcl).
if {[llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}

# Model the neighbours
set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
