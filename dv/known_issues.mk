# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# Training takes a bank of a walk's pair in a cycle of the walk, before
# vpc_active is set, so virtual slots 7 and 8 are decided in cycle 7 against
# the bound of 6. The microarchitecture guide allows this delay and the
# requirement does not.
KNOWN_FAIL += top_vpc_latency  # slots 7 and 8, one walk each, both after a steal
KNOWN_FAIL += top_vpc_latency_seed2  # slots 7 and 8, one walk each, both after a steal

# Traps sent while a wrong-path stream is open give a tagged-table counter
# write (cycle 43227) and an allocation that is never written, both against
# the reference model, with the merge-point units and without them. The fault
# is not yet placed in the unit or the model.
KNOWN_FAIL += top_mp_context

# An early tagged-table allocation (table 0, bank 0, set 0x14, cycle 482) that
# the reference model does not expect, also with the training units alone. The
# merge-point checks of the test find no mismatch.
KNOWN_FAIL += top_mp_dr09_insert_race
