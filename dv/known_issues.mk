# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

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
# Traps sent while a wrong-path stream is open give a tagged-table counter
# write (cycle 43227) and an allocation that is never written, both against
# the reference model, with the merge-point units and without them. The fault
# is not yet placed in the unit or the model.
KNOWN_FAIL += top_mp_context

# An early tagged-table allocation (table 0, bank 0, set 0x14, cycle 482) that
# the reference model does not expect, also with the training units alone. The
# merge-point checks of the test find no mismatch.
KNOWN_FAIL += top_mp_dr09_insert_race
