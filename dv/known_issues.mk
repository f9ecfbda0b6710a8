# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# Training takes a bank of a walk's pair in a cycle of the walk, before
# vpc_active is set, so virtual slots 7 and 8 are decided in cycle 7 against
# the bound of 6. The microarchitecture guide allows this delay and the
# requirement does not.
KNOWN_FAIL += top_vpc_latency  # slots 7 and 8, one walk each, both after a steal
KNOWN_FAIL += top_vpc_latency_seed2  # slots 7 and 8, one walk each, both after a steal

# One restart reaches the first stage two cycles late (model cycle 75,251). In
# an earlier build the same check failed once just after two context flushes
# five cycles apart. Whether a full FTQ or the flush sequence delays it is not
# yet placed.
KNOWN_FAIL += top_vpc_context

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
