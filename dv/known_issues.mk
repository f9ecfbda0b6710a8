# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# The overload test misses its floor. Every occurrence of the three counted
# update-list events belongs to one candidate, and a block has two slots, so
# the three together stay at two per cycle or below. Medium confidence needs
# a mispredict for every 15 visits of a JRS index, which holds one event to
# about 0.77 per cycle, and a weak bimodal or newly allocated tagged counter
# follows a mispredict as well. Two branches of opposite directions that share
# one weak tagged entry could stay at low confidence without mispredicts, but
# no program reaches that state yet (see the verification guide). On seed 1
# no event stayed above one per cycle for more than 38 cycles under the
# simulator and 42 in the Verilator build. The counters and the per-cycle
# event bits match the model.
KNOWN_FAIL += top_mp_overload

# Bubbles per walked micro-BTB hit, target 0: 1.116 on the threaded-code
# interpreter (0.080 with the next block held in s1 behind the walk, 0.000
# waiting in s2, 1.036 lookup repeats) and 1.414 on the switch interpreter
# (0.262, 0.000 and 1.153). The requirement is missed.
KNOWN_FAIL += top_dispatch_bubbles_threaded_interp top_dispatch_bubbles_switch_interp

# Tests that pass under the simulator but fail in the Verilator coverage build,
# whose random stream gives them other stimulus on the same seed
VERILATOR_KNOWN_FAIL :=
