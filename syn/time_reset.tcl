# Reset timing after placement

# Take off the synthesis exception on the reset, now that placement has
# buffered its net, so recovery and removal are timed and repaired.
set reset_inputs [get_ports -quiet rst_ni]
if {[llength $reset_inputs] > 0} {
  puts "time_reset: timing recovery and removal from rst_ni"
  unset_path_exceptions -from $reset_inputs
}
