# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

# The model's vpc group predicts every indirect exit through the virtual slots,
# and the unit does not walk them yet, so these fail until the walk is built.
KNOWN_FAIL += top_vpc_latency  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_dr05  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_dr06  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_all_useful  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_context  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_same_cycle  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_random  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_trace_switch_interp  # no VPC prediction walk in the unit
KNOWN_FAIL += top_vpc_trace_threaded_interp  # no VPC prediction walk in the unit
