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

# Training refusals under full prediction load, target below 1%: 25.000% of the
# trained records (32.500% in the Verilator coverage build) on the ring of 40
# regions with one always-taken conditional each,
# at one committed block per cycle, with eight-entry queues. Every conditional
# record now steps its bimodal counter, so the bimodal queue gets an operation per
# block, and the queue serves fewer than one operation per cycle when the lookups
# alternate banks. The requirement is missed.
KNOWN_FAIL += top_full_load

# The unit testbench's run of the same ring drops 6.117% of the bimodal and tagged
# operations at eight queue entries (1.667% at sixteen), so depth alone does not
# reach the 1% limit. The requirement is missed.
KNOWN_FAIL += train_unit_loops

# The wrong-path buffer on the main line does not yet follow the rule for a start
# beat that comes after its branch retired. It waits for a retirement that has
# already happened, so such an episode finds no merge, or is probed later by
# another instance of the branch in the same FTQ index. It also still abandons a
# start beat that meets its branch's retirement, and does not abandon one that
# follows a younger retirement. In make test under the simulator, top_mp_late_exit
# sees no insert for any of its 9 loop exits, where merge 0x300002 at distance 3
# with vector bit 31 is expected, and 5 inserts at distance 1 with an empty vector
# instead. top_mp_late_start sees 0 merges for 2,579 starts after the branch
# retired and 287 abandons of starts in the branch's retire cycle, where the
# reference model finds 2,804 merges for those two kinds of start and no abandon.
# top_mp_late_start_broken sees 0 abandons for 672 starts after a younger
# retirement. With the buffer that keeps the retirement records merged in,
# top_mp_late_exit passes, and the other two fail only as described below. The
# three tests leave this list when that buffer is on the main line and follows
# the rule below.
KNOWN_FAIL += top_mp_late_exit top_mp_late_start top_mp_late_start_broken

# An episode that waits for its branch ends when a retire lane with last set
# names its FTQ entry before any lane that carries the branch. The episode counts
# episode_abandoned only when that lane's PC is above the branch PC. A lane below
# it means that a back-end redirect cut the block before the branch, so the
# episode ends without a count. The buffer that keeps the retirement records
# counts episode_abandoned in both cases. In make test under the simulator with
# that buffer merged in, each test below fails on episode_abandoned pulses that
# the model does not owe. The model ended this many episodes below the branch
# PC: top_random_1 and checks_top_random_1 14, top_random_2 5, top_random_3 10,
# top_vpc_random 118, top_vpc_random_seed2 140, top_vpc_random_seed3 134,
# top_dr03_random_start 29, top_dr03_random_start_seed2 11,
# top_dr03_random_start_seed3 3, top_pf_refuse_random 14, top_mp_late_start 3
# and top_mp_late_start_broken 3. The three vpc tests stop at 50 reported
# errors. A copy of the model that counts both cases passes every one of these
# tests on the same merge, and none of them ends an episode at a lane above the
# branch PC. Mutant m068 is judged by top_vpc_random_seed2, so its baseline fails
# on that merge as well. With the main line's buffer, which keeps waiting and
# counts nothing, the eleven random-program tests pass. They leave this list when
# the buffer ends such an episode without a count.
KNOWN_FAIL += top_random_1 top_random_2 top_random_3 checks_top_random_1 \
  top_vpc_random top_vpc_random_seed2 top_vpc_random_seed3 top_dr03_random_start \
  top_dr03_random_start_seed2 top_dr03_random_start_seed3 top_pf_refuse_random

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

