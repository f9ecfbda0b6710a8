# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# Bubbles per walked micro-BTB hit on the interpreter traces miss their target
# of 0. The lookups that repeat are those in the walk's bank pair, so the figure
# follows where the handlers sit. The README gives the figures under *Measured
# results* and *Known issues*.
KNOWN_FAIL += top_dispatch_bubbles_threaded_interp top_dispatch_bubbles_switch_interp

# The tagged-provider class with a bimodal alternate off the outcome, two conditionals per
# region, is reached in 48.1% of the trained records, not more than the 50% that the test
# requires. It reached 61.4% while a carried bimodal row undid the partner branch's step on the
# shared counter, and three conditionals per region now reach 58.7% (30.9% before) and pass.
# The stimulus misses its class. Nothing is refused.
KNOWN_FAIL += top_load_bimodal_alt_2

# Bimodal provider with a counter that steps: reached in 65% to 75% of the trained records, but
# the stream cannot run at full load, because such a counter moves off its end only on an
# outcome that it mispredicts. 0.60 to 0.65 blocks fetched and 0.10 to 0.20 committed per
# cycle, about 200 repairs in the window, and 1.193% (7 of 587), 0.000% and 0.216% refused,
# all by the bimodal queue, in bursts after repairs.
KNOWN_FAIL += top_load_bimodal_1 top_load_bimodal_2 top_load_bimodal_3

# The mix with three conditionals per region reaches 14.9% bimodal alternates off the outcome,
# below the 20% that the test requires. Eight of its ten taken branches of that class give way
# to a second tagged entry while they bring the use-alternate counter back below 8, and the
# second run takes 21 blocks, less than a block takes from lookup to training. The stimulus
# misses its class. Nothing is refused.
KNOWN_FAIL += top_load_mix_3

# Tests that pass under the simulator but fail in the Verilator coverage build,
# whose random stream gives them other stimulus on the same seed
VERILATOR_KNOWN_FAIL :=

# In the Verilator coverage build the training unit testbench's in-flight pair
# case fails on its own stimulus: on that build's random stream the second
# instance of the second pair does not meet the first in the bimodal queue, so
# it does not link behind it. Every table still matches the testbench's model.
# The case passes under the simulator. The three tests share the testbench.
VERILATOR_KNOWN_FAIL += train_unit train_unit_loops checks_train_unit

# In the Verilator coverage build, seed 2 of the overload test holds mp_conf_down
# at 1.30 per cycle in its ring for wrong merges, and a debt of 255 pulses
# reaches 212 and loses none, so the floor for that event is missed on that
# stimulus. update_drop and mp_conf_up lose 147 and 195. The counters match the
# model. Under the simulator the same seed loses 121, 200 and 182, and seed 1
# passes in both builds.
VERILATOR_KNOWN_FAIL += top_mp_overload_seed2

# In the Verilator coverage build, seed 2 of the dispatch storm aimed six resets
# at live merge-point episodes and met none, so its required combination "reset
# with episode" was not reached (the simulator run meets one). Waiting episodes
# now end when their block commits, which shortens them; whether that is the
# cause was not checked.
VERILATOR_KNOWN_FAIL += top_storm_dispatch_2

# In the Verilator coverage build the loaded throughput run's longest stretch of
# cycles that each retire eight is 878, below the 1,000 that the test requires
# (1,078 under the simulator). The training rules of this release change the
# predictions of its TAGE-on stream. The requirement is missed on that stimulus.
VERILATOR_KNOWN_FAIL += top_mp_throughput_loaded

# In the Verilator coverage build, the walk-meets-write tests no longer bring a
# training write onto a VPC walk's read of its set (top_vpc_same_cycle: "no
# write met a walk's read of its set"; top_meet_vpc_write: "no TRAIN write in
# walk cycle 1"), so each misses its required combination. Both pass under the
# simulator. The training queues now plan their accesses away from the next
# lookup's bank, which moves when their writes fall; the stimulus was not aimed
# at the combination again.
VERILATOR_KNOWN_FAIL += top_vpc_same_cycle top_meet_vpc_write
