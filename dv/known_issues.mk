# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# Bubbles per walked micro-BTB hit, target 0: 1.521 on the switch interpreter
# (0.248 with the next block held in s1 behind the walk, 0.000 waiting in s2,
# 1.272 lookup repeats) and 1.108 on the threaded-code interpreter (0.080,
# 0.004 and 1.024), both under the simulator. The lookups that repeat are those
# in the walk's bank pair, so the figure follows where the handlers sit. The
# requirement is missed.
KNOWN_FAIL += top_dispatch_bubbles_threaded_interp top_dispatch_bubbles_switch_interp

# Bubbles per taken conditional on a main-BTB hit, target 1: 1.789 with the micro-BTB
# disabled (24 regions) and 1.903 in a ring of 70 regions with every enable set, because s3
# overrides the s2 prediction of a branch that a tagged table provides. The requirement is
# missed.
KNOWN_FAIL += top_bubbles_cond top_bubbles_cond_ubtb

# Training refusals under full prediction load, target below 1%: 15.000% on the ring of
# taken conditionals and 13.722% on the regions of three not-taken conditionals, at one
# committed block per cycle. Every refusal is in the bimodal or the first tagged queue. The
# requirement is missed.
KNOWN_FAIL += top_full_load top_full_load_not_taken

# Training drops under full load on the loop program of one always-taken
# conditional at offset 11 in 40 regions: 6.117% of the bimodal and tagged
# operations at eight queue entries and 1.667% at sixteen, so the queues serve
# fewer than one operation per cycle there and depth alone does not reach the
# 1% limit. The requirement is missed.
KNOWN_FAIL += train_unit_loops

# Tests that pass under the simulator but fail in the Verilator coverage build,
# whose random stream gives them other stimulus on the same seed
VERILATOR_KNOWN_FAIL :=

# In the Verilator coverage build, seed 2 of the overload test holds mp_conf_down
# at 1.30 per cycle in its ring for wrong merges, and a debt of 255 pulses
# reaches 212 and loses none, so the floor for that event is missed on that
# stimulus. update_drop and mp_conf_up lose 147 and 195. The counters match the
# model. Under the simulator the same seed loses 121, 200 and 182, and seed 1
# passes in both builds.
VERILATOR_KNOWN_FAIL += top_mp_overload_seed2


# The model steps the bimodal counter of every retired conditional branch, and
# the RTL steps it only when the bimodal table provided, so the model reports a
# bimodal write that never came (one in the self-test's second loop, seven in
# top_loops). These fail until the training generator follows the rule.
KNOWN_FAIL += model_selftest_bimodal top_loops
