# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# The reference model raises the usefulness of a correct prediction's winning
# virtual slot even when an earlier walk has given the slot another target.
# The unit leaves it alone, as the microarchitecture guide says, and the model
# then reports the missing raise and the mismatches that follow from it.
KNOWN_FAIL += top_trace_switch_interp  # first mismatch at model cycle 1,213, 2,078 in all

# A BTB write that places an entry (block 2405) and a usefulness raise (block
# 2404) on bank 2, set 11 differ from the reference model at cycle 38,637.
# Main shows the same two, and a model that checks the raise's target still
# reports them. The fault is not yet placed in the unit or the model.
KNOWN_FAIL += top_vpc_random

# A restart reaches the first stage one or two cycles late while the FTQ is
# full of committed blocks, because training walks of a dispatch branch that
# mispredicts every two or three blocks still hold the commit reader.
KNOWN_FAIL += top_vpc_dr06  # three late restarts
KNOWN_FAIL += top_vpc_same_cycle  # three late restarts

# One restart reaches the first stage two cycles late (model cycle 75,251). In
# an earlier build the same check failed once just after two context flushes
# five cycles apart. Whether a full FTQ or the flush sequence delays it is not
# yet placed.
KNOWN_FAIL += top_vpc_context

# Traps sent while a wrong-path stream is open give a tagged-table counter
# write (cycle 43227) and an allocation that is never written, both against
# the reference model, with the merge-point units and without them. The fault
# is not yet placed in the unit or the model.
KNOWN_FAIL += top_mp_context

# An early tagged-table allocation (table 0, bank 0, set 0x14, cycle 482) that
# the reference model does not expect, also with the training units alone. The
# merge-point checks of the test find no mismatch.
KNOWN_FAIL += top_mp_dr09_insert_race
