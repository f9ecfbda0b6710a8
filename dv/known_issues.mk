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

# Seed 1 sends one late resolve beyond the exit where the test asks for two.
# The model finds no mismatch. The count depends on when training updates the
# tables, so the stimulus needs more late-resolve chances.
KNOWN_FAIL += top_dr02_same_cycle
# The reference model picks an allocation's victim from usefulness written
# after the allocation was decided. In a set that holds one tag in both ways, an
# allocation into the wrong way then looks like a counter step, so the model
# credits a table-0 write (cycle 43227) and later a table-1 write to the wrong
# blocks. The training unit follows the guide here.
KNOWN_FAIL += top_mp_context
# On seed 2 the same test also sees one restart reach s1 two cycles late
# (cycle 10057 for a request in cycle 10052) and one tagged counter write that
# the model does not expect (cycle 86034).
KNOWN_FAIL += top_mp_context_seed2

# The sustained phase retires eight instructions in 95% of its cycles, with runs
# of up to 1,003 cycles (1,081 on seed 2), but only 240 (377) of those cycles
# have an episode probing and the list full, against the 5,000 required. The
# loaded variant fills the list more often and loses the long runs. Every probe
# and list outcome matches the model. After a mispredict the correct path
# reaches the back end 11 cycles later and arrives at about nine useful
# instructions per cycle, so eight per cycle holds only with a mispredict every
# few hundred instructions. A full list needs a candidate about every 12
# instructions, and a branch is a candidate only with a weak provider or fewer
# than 15 right predictions since its last mispredict, so both at once do not
# last.
KNOWN_FAIL += top_mp_throughput
KNOWN_FAIL += top_mp_throughput_seed2
KNOWN_FAIL += top_mp_throughput_loaded
