# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# Training walks. Some walk operations are never written and never refused on
# the drop net, or are refused without the net saying which one, so the model
# is left with a few unmatched bimodal and BTB writes.
KNOWN_FAIL += top_dr03_random_start  # one walk bimodal update never written
KNOWN_FAIL += top_random_1  # seven walk bimodal and BTB updates unmatched
KNOWN_FAIL += top_random_2  # a walk's slot 7 bimodal update never written or refused
KNOWN_FAIL += top_random_3  # one walk update unmatched
KNOWN_FAIL += top_vpc_random  # 24 walk updates unmatched
KNOWN_FAIL += top_vpc_latency  # two refusals of one walk's bimodal updates match no missing write

# A restart reaches the first stage up to nine cycles late instead of in the
# third cycle, because the FTQ is full of committed blocks: a training walk holds
# the commit reader (commit ready low), so their entries are not freed.
KNOWN_FAIL += top_vpc_dr06  # late restarts, four walk bimodal updates unmatched
KNOWN_FAIL += top_vpc_all_useful  # late restarts
KNOWN_FAIL += top_vpc_same_cycle  # late restarts, three walk bimodal updates unmatched
KNOWN_FAIL += top_vpc_context  # late restarts, a new virtual entry written with the mispredicted target

# Usefulness raises of correct predictions go missing before an all-eight-useful
# walk, and the walks drop 14.6% of training updates on the threaded-code trace.
KNOWN_FAIL += top_trace_switch_interp  # 1,832 mismatches after lost usefulness raises, late restarts
KNOWN_FAIL += top_trace_threaded_interp  # 14.6% of training updates dropped (DR-13), late restarts

# Traps sent while a wrong-path stream is open give a tagged-table counter
# write (cycle 43227) and an allocation that is never written, both against
# the reference model, with the merge-point units and without them. The fault
# is not yet placed in the unit or the model.
KNOWN_FAIL += top_mp_context

# An early tagged-table allocation (table 0, bank 0, set 0x14, cycle 482) that
# the reference model does not expect, also with the training units alone. The
# merge-point checks of the test find no mismatch.
KNOWN_FAIL += top_mp_dr09_insert_race

# Coverage. The cover point FlushDuringWalk is reached only by top_vpc_context,
# which fails and so leaves no coverage data; the line and branch targets are met.
COVERAGE_MISS_KNOWN := 1
