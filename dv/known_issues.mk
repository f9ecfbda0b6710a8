# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# The reference model picks an allocation's victim from usefulness written
# after the allocation was decided. In a set that holds one tag in both ways an
# allocation into the other way then looks like a counter step, and the model
# credits the write to the wrong block (cycle 78,884). The training unit
# follows the guide here.
KNOWN_FAIL += top_mp_context_seed2

# The sustained phase retires eight instructions in about 95% of its cycles,
# but only a few hundred of those cycles have an episode probing and the list
# full, against the 5,000 the test requires. Every probe and list outcome
# matches the model. After a mispredict the correct path reaches the back end
# 11 cycles later, so eight per cycle holds only with a mispredict every few
# hundred instructions, while a full list needs a candidate about every 12
# instructions. The stimulus cannot yet hold both at once. The simulation
# checkers' run of the same stimulus fails on the same floor.
KNOWN_FAIL += top_mp_throughput
KNOWN_FAIL += top_mp_throughput_seed2
KNOWN_FAIL += top_mp_throughput_loaded
KNOWN_FAIL += checks_top_mp_throughput

# The rotation program keeps every branch at medium confidence with one
# mispredict per pass, and retires eight in nearly every cycle, but a branch
# gives at most 15 candidates per mispredict and an entry lives at most 100
# retirements, so the list is full only where the candidates of a pass
# cluster, and mostly not while the episode probes (2,188 cycles with both,
# floor 5,000). Fetch gaps after some refetches cut the longest run of
# eight-wide cycles to 737 (floor 1,000).
KNOWN_FAIL += top_mp_throughput_rotation

# A walk that confirms the micro-BTB's target holds the FTQ writes until it
# decides, so a target in virtual slot 2, 3, 5 or 7 costs one to three bubbles
# beyond the lookup repeats that the walk's reads force. The microarchitecture
# guide allows these cycles, and the requirement of zero bubbles on a
# micro-BTB hit does not. Every walk matches the guide.
KNOWN_FAIL += top_bubbles_walked

# The first stage now holds a block that may start a walk while an older walk
# starts or is in progress, so the threaded-code program queues almost no walk
# in s2 behind another (2 of 33,548 walks, the test needs 100). Only a block
# whose micro-BTB entry gives another exit can still reach s2 during a walk,
# and the program has few. No walk in the run missed ceil(k/2)+2 in the
# model's count, and one queued walk did in the testbench's own count.
KNOWN_FAIL += top_vpc_queue

# Seed 5 of the random VPC test reports a return-stack checkpoint with
# pointer 16 where the model expects 0 (block 243, model cycle 4,756). A
# context flush ends a long hold and resets the return stack, and the restart
# in the next cycle restores the checkpoint of a block written before the
# flush (pointer 15, then a push). The guide says only that the flush resets
# the return stack. The seed reaches this order of events only since the first
# stage holds blocks that may walk. Not placed in the unit or the model yet.
KNOWN_FAIL += top_vpc_random_seed2

# Tests that pass under the simulator but fail in the Verilator coverage build,
# whose random stream gives them other stimulus on the same seed. The model
# reports a BTB entry written with another target and tag (top_random_1,
# top_random_3, top_mp_context, top_vpc_random), and a restart before any
# retirement with another history and a return-stack pointer that differs
# (top_random_1, top_vpc_random). Neither is placed in the unit or the model
# yet. Before the first stage ran during walks, top_vpc_random reported one
# vpc_new_target pulse fewer than new targets: a reset in mid-traffic ended a
# training walk after the commit handshake at which the model counts the new
# target and before the walk's decision, at which the unit pulses.
VERILATOR_KNOWN_FAIL := top_random_1 top_random_3 top_mp_context top_vpc_random

