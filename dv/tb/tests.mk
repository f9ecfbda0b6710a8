# Top-level tests

# Features that meet under load. These long tests come first, so that a parallel run starts
# them early.

TESTS += top_storm_1
top_storm_1_TOP := tb_top
top_storm_1_FILES := dv/tb/tb.f
top_storm_1_SEED := 1
top_storm_1_ARGS := +test=storm

TESTS += top_storm_2
top_storm_2_TOP := tb_top
top_storm_2_FILES := dv/tb/tb.f
top_storm_2_SEED := 2
top_storm_2_ARGS := +test=storm

TESTS += top_storm_3
top_storm_3_TOP := tb_top
top_storm_3_FILES := dv/tb/tb.f
top_storm_3_SEED := 3
top_storm_3_ARGS := +test=storm

# The storm on a dispatch branch to eight handlers, with the waiting-entry checks on

TESTS += top_storm_dispatch_1
top_storm_dispatch_1_TOP := tb_top
top_storm_dispatch_1_FILES := dv/tb/tb.f
top_storm_dispatch_1_SEED := 1
top_storm_dispatch_1_ARGS := +test=storm +dispatch

TESTS += top_storm_dispatch_2
top_storm_dispatch_2_TOP := tb_top
top_storm_dispatch_2_FILES := dv/tb/tb.f
top_storm_dispatch_2_SEED := 2
top_storm_dispatch_2_ARGS := +test=storm +dispatch

TESTS += top_storm_dispatch_3
top_storm_dispatch_3_TOP := tb_top
top_storm_dispatch_3_FILES := dv/tb/tb.f
top_storm_dispatch_3_SEED := 3
top_storm_dispatch_3_ARGS := +test=storm +dispatch

TESTS += top_straight
top_straight_TOP := tb_top
top_straight_FILES := dv/tb/tb.f
top_straight_SEED := 1
top_straight_ARGS := +test=straight

TESTS += top_loops
top_loops_TOP := tb_top
top_loops_FILES := dv/tb/tb.f
top_loops_SEED := 1
top_loops_ARGS := +test=loops

TESTS += top_dr11_branchy
top_dr11_branchy_TOP := tb_top
top_dr11_branchy_FILES := dv/tb/tb.f
top_dr11_branchy_SEED := 1
top_dr11_branchy_ARGS := +test=dr11_branchy

TESTS += top_bubbles
top_bubbles_TOP := tb_top
top_bubbles_FILES := dv/tb/tb.f
top_bubbles_SEED := 1
top_bubbles_ARGS := +test=bubbles

# The same, then bubbles per walked indirect exit for every winning slot
TESTS += top_bubbles_walked
top_bubbles_walked_TOP := tb_top
top_bubbles_walked_FILES := dv/tb/tb.f
top_bubbles_walked_SEED := 1
top_bubbles_walked_ARGS := +test=bubbles +walked

# Taken conditionals on main-BTB hits, with the micro-BTB disabled and in a ring larger than it
TESTS += top_bubbles_cond
top_bubbles_cond_TOP := tb_top
top_bubbles_cond_FILES := dv/tb/tb.f
top_bubbles_cond_SEED := 1
top_bubbles_cond_ARGS := +test=bubbles_cond +regions=24 +ubtb_off

TESTS += top_bubbles_cond_ubtb
top_bubbles_cond_ubtb_TOP := tb_top
top_bubbles_cond_ubtb_FILES := dv/tb/tb.f
top_bubbles_cond_ubtb_SEED := 1
top_bubbles_cond_ubtb_ARGS := +test=bubbles_cond +regions=70

# Training refusals with one block predicted, committed and trained per cycle
TESTS += top_full_load
top_full_load_TOP := tb_top
top_full_load_FILES := dv/tb/tb.f
top_full_load_SEED := 1
top_full_load_ARGS := +test=full_load +program=cond_ring

TESTS += top_full_load_not_taken
top_full_load_not_taken_TOP := tb_top
top_full_load_not_taken_FILES := dv/tb/tb.f
top_full_load_not_taken_SEED := 1
top_full_load_not_taken_ARGS := +test=full_load +program=not_taken_three

TESTS += top_full_load_tagged_alt
top_full_load_tagged_alt_TOP := tb_top
top_full_load_tagged_alt_FILES := dv/tb/tb.f
top_full_load_tagged_alt_SEED := 1
top_full_load_tagged_alt_ARGS := +test=full_load +program=cond_ring_skip

# The same skips on 16-bit conditionals from 0x400000, with one-cycle and four-cycle execution
TESTS += top_full_load_skip_exec1
top_full_load_skip_exec1_TOP := tb_top
top_full_load_skip_exec1_FILES := dv/tb/tb.f
top_full_load_skip_exec1_SEED := 1
top_full_load_skip_exec1_ARGS := +test=full_load_skip +execute=1

TESTS += top_full_load_skip_exec4
top_full_load_skip_exec4_TOP := tb_top
top_full_load_skip_exec4_FILES := dv/tb/tb.f
top_full_load_skip_exec4_SEED := 1
top_full_load_skip_exec4_ARGS := +test=full_load_skip +execute=4

# Two rings whose conditionals share bimodal counters, one always taken and one not taken after
# two visits, with one to four-cycle execution and one or two cycles at random
TESTS += top_load_shared_rings_exec1
top_load_shared_rings_exec1_TOP := tb_top
top_load_shared_rings_exec1_FILES := dv/tb/tb.f
top_load_shared_rings_exec1_SEED := 1
top_load_shared_rings_exec1_ARGS := +test=load_shared_rings +execute=1

TESTS += top_load_shared_rings_exec2
top_load_shared_rings_exec2_TOP := tb_top
top_load_shared_rings_exec2_FILES := dv/tb/tb.f
top_load_shared_rings_exec2_SEED := 1
top_load_shared_rings_exec2_ARGS := +test=load_shared_rings +execute=2

TESTS += top_load_shared_rings_exec3
top_load_shared_rings_exec3_TOP := tb_top
top_load_shared_rings_exec3_FILES := dv/tb/tb.f
top_load_shared_rings_exec3_SEED := 1
top_load_shared_rings_exec3_ARGS := +test=load_shared_rings +execute=3

TESTS += top_load_shared_rings_exec4
top_load_shared_rings_exec4_TOP := tb_top
top_load_shared_rings_exec4_FILES := dv/tb/tb.f
top_load_shared_rings_exec4_SEED := 1
top_load_shared_rings_exec4_ARGS := +test=load_shared_rings +execute=4

TESTS += top_load_shared_rings_exec_random
top_load_shared_rings_exec_random_TOP := tb_top
top_load_shared_rings_exec_random_FILES := dv/tb/tb.f
top_load_shared_rings_exec_random_SEED := 1
top_load_shared_rings_exec_random_ARGS := +test=load_shared_rings +execute=1 +execute_max=2

# The same rings with 12 branch pairs, so that a branch's partner in the other ring trains
# between the branch's lookup and its own bimodal write
TESTS += top_load_shared_rings_12_exec1
top_load_shared_rings_12_exec1_TOP := tb_top
top_load_shared_rings_12_exec1_FILES := dv/tb/tb.f
top_load_shared_rings_12_exec1_SEED := 1
top_load_shared_rings_12_exec1_ARGS := +test=load_shared_rings +pairs=12 +require_moved +execute=1

TESTS += top_load_shared_rings_12_exec2
top_load_shared_rings_12_exec2_TOP := tb_top
top_load_shared_rings_12_exec2_FILES := dv/tb/tb.f
top_load_shared_rings_12_exec2_SEED := 1
top_load_shared_rings_12_exec2_ARGS := +test=load_shared_rings +pairs=12 +require_moved +execute=2

TESTS += top_load_shared_rings_12_exec_random
top_load_shared_rings_12_exec_random_TOP := tb_top
top_load_shared_rings_12_exec_random_FILES := dv/tb/tb.f
top_load_shared_rings_12_exec_random_SEED := 1
top_load_shared_rings_12_exec_random_ARGS := +test=load_shared_rings +pairs=12 +require_moved +execute=1 +execute_max=2

# Training operations that the recorded metadata leaves out while an older instance trains
TESTS += top_filter_in_flight
top_filter_in_flight_TOP := tb_top
top_filter_in_flight_FILES := dv/tb/tb.f
top_filter_in_flight_SEED := 1
top_filter_in_flight_ARGS := +test=filter_in_flight

# Training refusals under full load for one TAGE provider and alternate class each, with one,
# two and three conditionals per region

TESTS += top_load_bimodal_1
top_load_bimodal_1_TOP := tb_top
top_load_bimodal_1_FILES := dv/tb/tb.f
top_load_bimodal_1_SEED := 1
top_load_bimodal_1_ARGS := +test=load +class=bimodal +conds=1

TESTS += top_load_bimodal_2
top_load_bimodal_2_TOP := tb_top
top_load_bimodal_2_FILES := dv/tb/tb.f
top_load_bimodal_2_SEED := 1
top_load_bimodal_2_ARGS := +test=load +class=bimodal +conds=2

TESTS += top_load_bimodal_3
top_load_bimodal_3_TOP := tb_top
top_load_bimodal_3_FILES := dv/tb/tb.f
top_load_bimodal_3_SEED := 1
top_load_bimodal_3_ARGS := +test=load +class=bimodal +conds=3

TESTS += top_load_bimodal_alt_1
top_load_bimodal_alt_1_TOP := tb_top
top_load_bimodal_alt_1_FILES := dv/tb/tb.f
top_load_bimodal_alt_1_SEED := 1
top_load_bimodal_alt_1_ARGS := +test=load +class=bim_alt +conds=1

TESTS += top_load_bimodal_alt_2
top_load_bimodal_alt_2_TOP := tb_top
top_load_bimodal_alt_2_FILES := dv/tb/tb.f
top_load_bimodal_alt_2_SEED := 1
top_load_bimodal_alt_2_ARGS := +test=load +class=bim_alt +conds=2

TESTS += top_load_bimodal_alt_3
top_load_bimodal_alt_3_TOP := tb_top
top_load_bimodal_alt_3_FILES := dv/tb/tb.f
top_load_bimodal_alt_3_SEED := 1
top_load_bimodal_alt_3_ARGS := +test=load +class=bim_alt +conds=3

TESTS += top_load_tagged_alt_1
top_load_tagged_alt_1_TOP := tb_top
top_load_tagged_alt_1_FILES := dv/tb/tb.f
top_load_tagged_alt_1_SEED := 1
top_load_tagged_alt_1_ARGS := +test=load +class=tag_alt +conds=1

TESTS += top_load_tagged_alt_2
top_load_tagged_alt_2_TOP := tb_top
top_load_tagged_alt_2_FILES := dv/tb/tb.f
top_load_tagged_alt_2_SEED := 1
top_load_tagged_alt_2_ARGS := +test=load +class=tag_alt +conds=2

TESTS += top_load_tagged_alt_3
top_load_tagged_alt_3_TOP := tb_top
top_load_tagged_alt_3_FILES := dv/tb/tb.f
top_load_tagged_alt_3_SEED := 1
top_load_tagged_alt_3_ARGS := +test=load +class=tag_alt +conds=3

TESTS += top_load_mix_1
top_load_mix_1_TOP := tb_top
top_load_mix_1_FILES := dv/tb/tb.f
top_load_mix_1_SEED := 1
top_load_mix_1_ARGS := +test=load +class=mix +conds=1

TESTS += top_load_mix_2
top_load_mix_2_TOP := tb_top
top_load_mix_2_FILES := dv/tb/tb.f
top_load_mix_2_SEED := 1
top_load_mix_2_ARGS := +test=load +class=mix +conds=2

TESTS += top_load_mix_3
top_load_mix_3_TOP := tb_top
top_load_mix_3_FILES := dv/tb/tb.f
top_load_mix_3_SEED := 1
top_load_mix_3_ARGS := +test=load +class=mix +conds=3

TESTS += top_dr01_mid_redirect
top_dr01_mid_redirect_TOP := tb_top
top_dr01_mid_redirect_FILES := dv/tb/tb.f
top_dr01_mid_redirect_SEED := 1
top_dr01_mid_redirect_ARGS := +test=dr01_mid_redirect

TESTS += top_dr02_same_cycle
top_dr02_same_cycle_TOP := tb_top
top_dr02_same_cycle_FILES := dv/tb/tb.f
top_dr02_same_cycle_SEED := 1
top_dr02_same_cycle_ARGS := +test=dr02_same_cycle

TESTS += top_dr03_reset
top_dr03_reset_TOP := tb_top
top_dr03_reset_FILES := dv/tb/tb.f
top_dr03_reset_SEED := 1
top_dr03_reset_ARGS := +test=dr03_reset

TESTS += top_dr03_random_start
top_dr03_random_start_TOP := tb_top
top_dr03_random_start_FILES := dv/tb/tb.f
top_dr03_random_start_SEED := 11
top_dr03_random_start_ARGS := +test=random +records=20000 +resets=2
top_dr03_random_start_RANDOM_START := mbp_top

TESTS += top_dr04_fence
top_dr04_fence_TOP := tb_top
top_dr04_fence_FILES := dv/tb/tb.f
top_dr04_fence_SEED := 1
top_dr04_fence_ARGS := +test=dr04_fence

TESTS += top_dr07_ras_limit
top_dr07_ras_limit_TOP := tb_top
top_dr07_ras_limit_FILES := dv/tb/tb.f
top_dr07_ras_limit_SEED := 1
top_dr07_ras_limit_ARGS := +test=dr07_ras_limit

TESTS += top_dr08_two_instances
top_dr08_two_instances_TOP := tb_top
top_dr08_two_instances_FILES := dv/tb/tb.f
top_dr08_two_instances_SEED := 1
top_dr08_two_instances_ARGS := +test=dr08_two_instances

TESTS += top_linked_left_out
top_linked_left_out_TOP := tb_top
top_linked_left_out_FILES := dv/tb/tb.f
top_linked_left_out_SEED := 1
top_linked_left_out_ARGS := +test=linked_left_out

TESTS += top_after_commit
top_after_commit_TOP := tb_top
top_after_commit_FILES := dv/tb/tb.f
top_after_commit_SEED := 1
top_after_commit_ARGS := +test=after_commit

TESTS += top_redirect_first
top_redirect_first_TOP := tb_top
top_redirect_first_FILES := dv/tb/tb.f
top_redirect_first_SEED := 1
top_redirect_first_ARGS := +test=redirect_first

TESTS += top_btb_merge
top_btb_merge_TOP := tb_top
top_btb_merge_FILES := dv/tb/tb.f
top_btb_merge_SEED := 1
top_btb_merge_ARGS := +test=btb_merge

TESTS += top_straddle
top_straddle_TOP := tb_top
top_straddle_FILES := dv/tb/tb.f
top_straddle_SEED := 1
top_straddle_ARGS := +test=straddle

TESTS += top_three_branches
top_three_branches_TOP := tb_top
top_three_branches_FILES := dv/tb/tb.f
top_three_branches_SEED := 1
top_three_branches_ARGS := +test=three_branches

TESTS += top_coroutine
top_coroutine_TOP := tb_top
top_coroutine_FILES := dv/tb/tb.f
top_coroutine_SEED := 1
top_coroutine_ARGS := +test=coroutine

# Return stack with 32 and 31 live return addresses in a chain of calls

TESTS += top_ras_chain_32
top_ras_chain_32_TOP := tb_top
top_ras_chain_32_FILES := dv/tb/tb.f
top_ras_chain_32_SEED := 1
top_ras_chain_32_ARGS := +test=ras_chain +depth=32

TESTS += top_ras_chain_31
top_ras_chain_31_TOP := tb_top
top_ras_chain_31_FILES := dv/tb/tb.f
top_ras_chain_31_SEED := 1
top_ras_chain_31_ARGS := +test=ras_chain +depth=31

TESTS += top_patch
top_patch_TOP := tb_top
top_patch_FILES := dv/tb/tb.f
top_patch_SEED := 1
top_patch_ARGS := +test=patch

TESTS += top_random_1
top_random_1_TOP := tb_top
top_random_1_FILES := dv/tb/tb.f
top_random_1_SEED := 1
top_random_1_ARGS := +test=random

TESTS += top_random_2
top_random_2_TOP := tb_top
top_random_2_FILES := dv/tb/tb.f
top_random_2_SEED := 2
top_random_2_ARGS := +test=random

TESTS += top_random_3
top_random_3_TOP := tb_top
top_random_3_FILES := dv/tb/tb.f
top_random_3_SEED := 3
top_random_3_ARGS := +test=random

# Trace-driven runs, which need make traces first

TESTS += top_trace_switch_interp
top_trace_switch_interp_TOP := tb_top
top_trace_switch_interp_FILES := dv/tb/tb.f
top_trace_switch_interp_SEED := 1
top_trace_switch_interp_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +drop_target

TESTS += top_trace_threaded_interp
top_trace_threaded_interp_TOP := tb_top
top_trace_threaded_interp_FILES := dv/tb/tb.f
top_trace_threaded_interp_SEED := 1
top_trace_threaded_interp_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +drop_target

TESTS += top_trace_sort
top_trace_sort_TOP := tb_top
top_trace_sort_FILES := dv/tb/tb.f
top_trace_sort_SEED := 1
top_trace_sort_ARGS := +test=trace +trace=$(BUILD)/traces/sort.trace +image=$(BUILD)/traces/sort.hex +drop_target

TESTS += top_trace_hash_probe
top_trace_hash_probe_TOP := tb_top
top_trace_hash_probe_FILES := dv/tb/tb.f
top_trace_hash_probe_SEED := 1
top_trace_hash_probe_ARGS := +test=trace +trace=$(BUILD)/traces/hash_probe.trace +image=$(BUILD)/traces/hash_probe.hex +drop_target

TESTS += top_trace_binary_search
top_trace_binary_search_TOP := tb_top
top_trace_binary_search_FILES := dv/tb/tb.f
top_trace_binary_search_SEED := 1
top_trace_binary_search_ARGS := +test=trace +trace=$(BUILD)/traces/binary_search.trace +image=$(BUILD)/traces/binary_search.hex +drop_target

# A code footprint about five times the I-cache
TESTS += top_trace_large_interp
top_trace_large_interp_TOP := tb_top
top_trace_large_interp_FILES := dv/tb/tb.f
top_trace_large_interp_SEED := 1
top_trace_large_interp_ARGS := +test=trace +trace=$(BUILD)/traces/large_interp.trace +image=$(BUILD)/traces/large_interp.hex +drop_target

# The same with the I-cache tag model, prefetch off and on
TESTS += top_trace_large_interp_pf_off
top_trace_large_interp_pf_off_TOP := tb_top
top_trace_large_interp_pf_off_FILES := dv/tb/tb.f
top_trace_large_interp_pf_off_SEED := 1
top_trace_large_interp_pf_off_ARGS := +test=trace +trace=$(BUILD)/traces/large_interp.trace +image=$(BUILD)/traces/large_interp.hex +ic_tags +pf_off +drop_target

TESTS += top_trace_large_interp_pf_on
top_trace_large_interp_pf_on_TOP := tb_top
top_trace_large_interp_pf_on_FILES := dv/tb/tb.f
top_trace_large_interp_pf_on_SEED := 1
top_trace_large_interp_pf_on_ARGS := +test=trace +trace=$(BUILD)/traces/large_interp.trace +image=$(BUILD)/traces/large_interp.hex +ic_tags +drop_target

# Prefetch off, then a reset and prefetch on, over the same records in one run
TESTS += top_pf_gain_large_interp
top_pf_gain_large_interp_TOP := tb_top
top_pf_gain_large_interp_FILES := dv/tb/tb.f
top_pf_gain_large_interp_SEED := 1
top_pf_gain_large_interp_ARGS := +test=pf_gain +trace=$(BUILD)/traces/large_interp.trace +image=$(BUILD)/traces/large_interp.hex +ic_tags +records=60000

# VPC indirect unit. The _off runs turn VPC off for the comparison figures.

TESTS += top_vpc_latency
top_vpc_latency_TOP := tb_top
top_vpc_latency_FILES := dv/tb/tb.f
top_vpc_latency_SEED := 1
top_vpc_latency_ARGS := +test=vpc_latency +heavy_training

TESTS += top_vpc_dr05
top_vpc_dr05_TOP := tb_top
top_vpc_dr05_FILES := dv/tb/tb.f
top_vpc_dr05_SEED := 1
top_vpc_dr05_ARGS := +test=vpc_dr05

TESTS += top_vpc_dr06
top_vpc_dr06_TOP := tb_top
top_vpc_dr06_FILES := dv/tb/tb.f
top_vpc_dr06_SEED := 1
top_vpc_dr06_ARGS := +test=vpc_dr06

TESTS += top_vpc_all_useful
top_vpc_all_useful_TOP := tb_top
top_vpc_all_useful_FILES := dv/tb/tb.f
top_vpc_all_useful_SEED := 1
top_vpc_all_useful_ARGS := +test=vpc_all_useful

TESTS += top_vpc_context
top_vpc_context_TOP := tb_top
top_vpc_context_FILES := dv/tb/tb.f
top_vpc_context_SEED := 1
top_vpc_context_ARGS := +test=vpc_context

TESTS += top_vpc_same_cycle
top_vpc_same_cycle_TOP := tb_top
top_vpc_same_cycle_FILES := dv/tb/tb.f
top_vpc_same_cycle_SEED := 1
top_vpc_same_cycle_ARGS := +test=vpc_same_cycle

TESTS += top_vpc_shared_set
top_vpc_shared_set_TOP := tb_top
top_vpc_shared_set_FILES := dv/tb/tb.f
top_vpc_shared_set_SEED := 2
top_vpc_shared_set_ARGS := +test=vpc_shared_set

TESTS += top_vpc_walk_flush
top_vpc_walk_flush_TOP := tb_top
top_vpc_walk_flush_FILES := dv/tb/tb.f
top_vpc_walk_flush_SEED := 1
top_vpc_walk_flush_ARGS := +test=vpc_walk_flush

TESTS += top_vpc_queue
top_vpc_queue_TOP := tb_top
top_vpc_queue_FILES := dv/tb/tb.f
top_vpc_queue_SEED := 1
top_vpc_queue_ARGS := +test=vpc_queue

TESTS += top_vpc_wait
top_vpc_wait_TOP := tb_top
top_vpc_wait_FILES := dv/tb/tb.f
top_vpc_wait_SEED := 1
top_vpc_wait_ARGS := +test=vpc_wait

# Micro-BTB walk bit and write register: an indirect slot 1 behind a cached
# conditional exit, a one-block loop and flushes against held writes, and a
# stale walk bit
TESTS += top_vpc_cond_exit
top_vpc_cond_exit_TOP := tb_top
top_vpc_cond_exit_FILES := dv/tb/tb.f
top_vpc_cond_exit_SEED := 1
top_vpc_cond_exit_ARGS := +test=vpc_cond_exit

TESTS += top_vpc_cond_exit_heavy
top_vpc_cond_exit_heavy_TOP := tb_top
top_vpc_cond_exit_heavy_FILES := dv/tb/tb.f
top_vpc_cond_exit_heavy_SEED := 1
top_vpc_cond_exit_heavy_ARGS := +test=vpc_cond_exit +heavy_training

TESTS += top_vpc_ubtb_write
top_vpc_ubtb_write_TOP := tb_top
top_vpc_ubtb_write_FILES := dv/tb/tb.f
top_vpc_ubtb_write_SEED := 1
top_vpc_ubtb_write_ARGS := +test=vpc_ubtb_write

TESTS += top_vpc_stale_bit
top_vpc_stale_bit_TOP := tb_top
top_vpc_stale_bit_FILES := dv/tb/tb.f
top_vpc_stale_bit_SEED := 1
top_vpc_stale_bit_ARGS := +test=vpc_stale_bit

TESTS += top_vpc_cond_exit_seed2
top_vpc_cond_exit_seed2_TOP := tb_top
top_vpc_cond_exit_seed2_FILES := dv/tb/tb.f
top_vpc_cond_exit_seed2_SEED := 2
top_vpc_cond_exit_seed2_ARGS := +test=vpc_cond_exit

TESTS += top_vpc_cond_exit_seed3
top_vpc_cond_exit_seed3_TOP := tb_top
top_vpc_cond_exit_seed3_FILES := dv/tb/tb.f
top_vpc_cond_exit_seed3_SEED := 3
top_vpc_cond_exit_seed3_ARGS := +test=vpc_cond_exit

TESTS += top_vpc_cond_exit_heavy_seed2
top_vpc_cond_exit_heavy_seed2_TOP := tb_top
top_vpc_cond_exit_heavy_seed2_FILES := dv/tb/tb.f
top_vpc_cond_exit_heavy_seed2_SEED := 2
top_vpc_cond_exit_heavy_seed2_ARGS := +test=vpc_cond_exit +heavy_training

TESTS += top_vpc_cond_exit_heavy_seed3
top_vpc_cond_exit_heavy_seed3_TOP := tb_top
top_vpc_cond_exit_heavy_seed3_FILES := dv/tb/tb.f
top_vpc_cond_exit_heavy_seed3_SEED := 3
top_vpc_cond_exit_heavy_seed3_ARGS := +test=vpc_cond_exit +heavy_training

TESTS += top_vpc_ubtb_write_seed2
top_vpc_ubtb_write_seed2_TOP := tb_top
top_vpc_ubtb_write_seed2_FILES := dv/tb/tb.f
top_vpc_ubtb_write_seed2_SEED := 2
top_vpc_ubtb_write_seed2_ARGS := +test=vpc_ubtb_write

TESTS += top_vpc_ubtb_write_seed3
top_vpc_ubtb_write_seed3_TOP := tb_top
top_vpc_ubtb_write_seed3_FILES := dv/tb/tb.f
top_vpc_ubtb_write_seed3_SEED := 3
top_vpc_ubtb_write_seed3_ARGS := +test=vpc_ubtb_write

TESTS += top_vpc_stale_bit_seed2
top_vpc_stale_bit_seed2_TOP := tb_top
top_vpc_stale_bit_seed2_FILES := dv/tb/tb.f
top_vpc_stale_bit_seed2_SEED := 2
top_vpc_stale_bit_seed2_ARGS := +test=vpc_stale_bit

TESTS += top_vpc_stale_bit_seed3
top_vpc_stale_bit_seed3_TOP := tb_top
top_vpc_stale_bit_seed3_FILES := dv/tb/tb.f
top_vpc_stale_bit_seed3_SEED := 3
top_vpc_stale_bit_seed3_ARGS := +test=vpc_stale_bit

# Repairs, context flushes and VPC_EN clears while an entry waits for its walk
TESTS += top_vpc_repair_wait_slot2
top_vpc_repair_wait_slot2_TOP := tb_top
top_vpc_repair_wait_slot2_FILES := dv/tb/tb.f
top_vpc_repair_wait_slot2_SEED := 1
top_vpc_repair_wait_slot2_ARGS := +test=vpc_repair_wait +winner=2

TESTS += top_vpc_repair_wait_slot4
top_vpc_repair_wait_slot4_TOP := tb_top
top_vpc_repair_wait_slot4_FILES := dv/tb/tb.f
top_vpc_repair_wait_slot4_SEED := 1
top_vpc_repair_wait_slot4_ARGS := +test=vpc_repair_wait +winner=4

TESTS += top_vpc_flush_wait
top_vpc_flush_wait_TOP := tb_top
top_vpc_flush_wait_FILES := dv/tb/tb.f
top_vpc_flush_wait_SEED := 1
top_vpc_flush_wait_ARGS := +test=vpc_flush_wait

TESTS += top_vpc_off_wait
top_vpc_off_wait_TOP := tb_top
top_vpc_off_wait_FILES := dv/tb/tb.f
top_vpc_off_wait_SEED := 1
top_vpc_off_wait_ARGS := +test=vpc_off_wait

# Bubbles per dispatch on the interpreters
TESTS += top_dispatch_bubbles_switch_interp
top_dispatch_bubbles_switch_interp_TOP := tb_top
top_dispatch_bubbles_switch_interp_FILES := dv/tb/tb.f
top_dispatch_bubbles_switch_interp_SEED := 1
top_dispatch_bubbles_switch_interp_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +dispatch_bubbles

TESTS += top_dispatch_bubbles_threaded_interp
top_dispatch_bubbles_threaded_interp_TOP := tb_top
top_dispatch_bubbles_threaded_interp_FILES := dv/tb/tb.f
top_dispatch_bubbles_threaded_interp_SEED := 1
top_dispatch_bubbles_threaded_interp_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +dispatch_bubbles

TESTS += top_vpc_random
top_vpc_random_TOP := tb_top
top_vpc_random_FILES := dv/tb/tb.f
top_vpc_random_SEED := 4
top_vpc_random_ARGS := +test=random +indirect_percent=25

TESTS += top_vpc_trace_switch_interp_off
top_vpc_trace_switch_interp_off_TOP := tb_top
top_vpc_trace_switch_interp_off_FILES := dv/tb/tb.f
top_vpc_trace_switch_interp_off_SEED := 1
top_vpc_trace_switch_interp_off_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +vpc_off +drop_target

TESTS += top_vpc_trace_threaded_interp_off
top_vpc_trace_threaded_interp_off_TOP := tb_top
top_vpc_trace_threaded_interp_off_FILES := dv/tb/tb.f
top_vpc_trace_threaded_interp_off_SEED := 1
top_vpc_trace_threaded_interp_off_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +vpc_off +drop_target

# VPC tests on a second seed

TESTS += top_vpc_latency_seed2
top_vpc_latency_seed2_TOP := tb_top
top_vpc_latency_seed2_FILES := dv/tb/tb.f
top_vpc_latency_seed2_SEED := 2
top_vpc_latency_seed2_ARGS := +test=vpc_latency +heavy_training

TESTS += top_vpc_latency_seed3
top_vpc_latency_seed3_TOP := tb_top
top_vpc_latency_seed3_FILES := dv/tb/tb.f
top_vpc_latency_seed3_SEED := 3
top_vpc_latency_seed3_ARGS := +test=vpc_latency +heavy_training

TESTS += top_vpc_latency_seed4
top_vpc_latency_seed4_TOP := tb_top
top_vpc_latency_seed4_FILES := dv/tb/tb.f
top_vpc_latency_seed4_SEED := 4
top_vpc_latency_seed4_ARGS := +test=vpc_latency +heavy_training

TESTS += top_vpc_wait_seed2
top_vpc_wait_seed2_TOP := tb_top
top_vpc_wait_seed2_FILES := dv/tb/tb.f
top_vpc_wait_seed2_SEED := 2
top_vpc_wait_seed2_ARGS := +test=vpc_wait

TESTS += top_vpc_wait_seed3
top_vpc_wait_seed3_TOP := tb_top
top_vpc_wait_seed3_FILES := dv/tb/tb.f
top_vpc_wait_seed3_SEED := 3
top_vpc_wait_seed3_ARGS := +test=vpc_wait

TESTS += top_vpc_dr05_seed2
top_vpc_dr05_seed2_TOP := tb_top
top_vpc_dr05_seed2_FILES := dv/tb/tb.f
top_vpc_dr05_seed2_SEED := 2
top_vpc_dr05_seed2_ARGS := +test=vpc_dr05

TESTS += top_vpc_dr06_seed2
top_vpc_dr06_seed2_TOP := tb_top
top_vpc_dr06_seed2_FILES := dv/tb/tb.f
top_vpc_dr06_seed2_SEED := 2
top_vpc_dr06_seed2_ARGS := +test=vpc_dr06

TESTS += top_vpc_all_useful_seed2
top_vpc_all_useful_seed2_TOP := tb_top
top_vpc_all_useful_seed2_FILES := dv/tb/tb.f
top_vpc_all_useful_seed2_SEED := 2
top_vpc_all_useful_seed2_ARGS := +test=vpc_all_useful

TESTS += top_vpc_context_seed2
top_vpc_context_seed2_TOP := tb_top
top_vpc_context_seed2_FILES := dv/tb/tb.f
top_vpc_context_seed2_SEED := 2
top_vpc_context_seed2_ARGS := +test=vpc_context

TESTS += top_vpc_same_cycle_seed2
top_vpc_same_cycle_seed2_TOP := tb_top
top_vpc_same_cycle_seed2_FILES := dv/tb/tb.f
top_vpc_same_cycle_seed2_SEED := 2
top_vpc_same_cycle_seed2_ARGS := +test=vpc_same_cycle

TESTS += top_vpc_random_seed2
top_vpc_random_seed2_TOP := tb_top
top_vpc_random_seed2_FILES := dv/tb/tb.f
top_vpc_random_seed2_SEED := 5
top_vpc_random_seed2_ARGS := +test=random +indirect_percent=25

TESTS += top_trace_switch_interp_seed2
top_trace_switch_interp_seed2_TOP := tb_top
top_trace_switch_interp_seed2_FILES := dv/tb/tb.f
top_trace_switch_interp_seed2_SEED := 2
top_trace_switch_interp_seed2_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +drop_target

TESTS += top_trace_threaded_interp_seed2
top_trace_threaded_interp_seed2_TOP := tb_top
top_trace_threaded_interp_seed2_FILES := dv/tb/tb.f
top_trace_threaded_interp_seed2_SEED := 2
top_trace_threaded_interp_seed2_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +drop_target

TESTS += top_vpc_trace_switch_interp_off_seed2
top_vpc_trace_switch_interp_off_seed2_TOP := tb_top
top_vpc_trace_switch_interp_off_seed2_FILES := dv/tb/tb.f
top_vpc_trace_switch_interp_off_seed2_SEED := 2
top_vpc_trace_switch_interp_off_seed2_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +vpc_off +drop_target

TESTS += top_vpc_trace_threaded_interp_off_seed2
top_vpc_trace_threaded_interp_off_seed2_TOP := tb_top
top_vpc_trace_threaded_interp_off_seed2_FILES := dv/tb/tb.f
top_vpc_trace_threaded_interp_off_seed2_SEED := 2
top_vpc_trace_threaded_interp_off_seed2_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +vpc_off +drop_target

# Merge-point tests

TESTS += top_mp_dr09_insert_race
top_mp_dr09_insert_race_TOP := tb_top
top_mp_dr09_insert_race_FILES := dv/tb/tb.f
top_mp_dr09_insert_race_SEED := 1
top_mp_dr09_insert_race_ARGS := +test=mp_dr09

TESTS += top_mp_dr10_port_rule
top_mp_dr10_port_rule_TOP := tb_top
top_mp_dr10_port_rule_FILES := dv/tb/tb.f
top_mp_dr10_port_rule_SEED := 1
top_mp_dr10_port_rule_ARGS := +test=mp_dr10

TESTS += top_mp_older_mispredict
top_mp_older_mispredict_TOP := tb_top
top_mp_older_mispredict_FILES := dv/tb/tb.f
top_mp_older_mispredict_SEED := 1
top_mp_older_mispredict_ARGS := +test=mp_older

TESTS += top_mp_window
top_mp_window_TOP := tb_top
top_mp_window_FILES := dv/tb/tb.f
top_mp_window_SEED := 1
top_mp_window_ARGS := +test=mp_window

TESTS += top_mp_context
top_mp_context_TOP := tb_top
top_mp_context_FILES := dv/tb/tb.f
top_mp_context_SEED := 1
top_mp_context_ARGS := +test=mp_context

TESTS += top_mp_buckets
top_mp_buckets_TOP := tb_top
top_mp_buckets_FILES := dv/tb/tb.f
top_mp_buckets_SEED := 1
top_mp_buckets_ARGS := +test=mp_buckets

TESTS += top_mp_throughput
top_mp_throughput_TOP := tb_top
top_mp_throughput_FILES := dv/tb/tb.f
top_mp_throughput_SEED := 1
top_mp_throughput_ARGS := +test=mp_throughput

# The throughput test's rotation program with TAGE on, so that training loads every
# table
TESTS += top_mp_throughput_loaded
top_mp_throughput_loaded_TOP := tb_top
top_mp_throughput_loaded_FILES := dv/tb/tb.f
top_mp_throughput_loaded_SEED := 1
top_mp_throughput_loaded_ARGS := +test=mp_throughput +tage_on

# Update-list occurrences above one per cycle, beyond what a debt of 255 event
# pulses could carry, with every event counter read back at the end
TESTS += top_mp_overload
top_mp_overload_TOP := tb_top
top_mp_overload_FILES := dv/tb/tb.f
top_mp_overload_SEED := 1
top_mp_overload_ARGS := +test=mp_overload

# Start beats after the branch retired: a loop exit whose start beat follows the
# branch's retirement, start beats held a random time after their resolve, and the
# same with streams that break the port rule
TESTS += top_mp_late_exit
top_mp_late_exit_TOP := tb_top
top_mp_late_exit_FILES := dv/tb/tb.f
top_mp_late_exit_SEED := 1
top_mp_late_exit_ARGS := +test=mp_late_exit

TESTS += top_mp_late_start
top_mp_late_start_TOP := tb_top
top_mp_late_start_FILES := dv/tb/tb.f
top_mp_late_start_SEED := 1
top_mp_late_start_ARGS := +test=mp_late_start

TESTS += top_mp_late_start_broken
top_mp_late_start_broken_TOP := tb_top
top_mp_late_start_broken_FILES := dv/tb/tb.f
top_mp_late_start_broken_SEED := 1
top_mp_late_start_broken_ARGS := +test=mp_late_start +break_rule

# Merge-point tests on a second seed

TESTS += top_mp_dr09_insert_race_seed2
top_mp_dr09_insert_race_seed2_TOP := tb_top
top_mp_dr09_insert_race_seed2_FILES := dv/tb/tb.f
top_mp_dr09_insert_race_seed2_SEED := 2
top_mp_dr09_insert_race_seed2_ARGS := +test=mp_dr09

TESTS += top_mp_dr10_port_rule_seed2
top_mp_dr10_port_rule_seed2_TOP := tb_top
top_mp_dr10_port_rule_seed2_FILES := dv/tb/tb.f
top_mp_dr10_port_rule_seed2_SEED := 2
top_mp_dr10_port_rule_seed2_ARGS := +test=mp_dr10

TESTS += top_mp_older_mispredict_seed2
top_mp_older_mispredict_seed2_TOP := tb_top
top_mp_older_mispredict_seed2_FILES := dv/tb/tb.f
top_mp_older_mispredict_seed2_SEED := 2
top_mp_older_mispredict_seed2_ARGS := +test=mp_older

TESTS += top_mp_window_seed2
top_mp_window_seed2_TOP := tb_top
top_mp_window_seed2_FILES := dv/tb/tb.f
top_mp_window_seed2_SEED := 2
top_mp_window_seed2_ARGS := +test=mp_window

TESTS += top_mp_context_seed2
top_mp_context_seed2_TOP := tb_top
top_mp_context_seed2_FILES := dv/tb/tb.f
top_mp_context_seed2_SEED := 2
top_mp_context_seed2_ARGS := +test=mp_context

TESTS += top_mp_buckets_seed2
top_mp_buckets_seed2_TOP := tb_top
top_mp_buckets_seed2_FILES := dv/tb/tb.f
top_mp_buckets_seed2_SEED := 2
top_mp_buckets_seed2_ARGS := +test=mp_buckets

TESTS += top_mp_throughput_seed2
top_mp_throughput_seed2_TOP := tb_top
top_mp_throughput_seed2_FILES := dv/tb/tb.f
top_mp_throughput_seed2_SEED := 2
top_mp_throughput_seed2_ARGS := +test=mp_throughput

TESTS += top_mp_overload_seed2
top_mp_overload_seed2_TOP := tb_top
top_mp_overload_seed2_FILES := dv/tb/tb.f
top_mp_overload_seed2_SEED := 2
top_mp_overload_seed2_ARGS := +test=mp_overload

# Random tests on further seeds

TESTS += top_dr03_random_start_seed2
top_dr03_random_start_seed2_TOP := tb_top
top_dr03_random_start_seed2_FILES := dv/tb/tb.f
top_dr03_random_start_seed2_SEED := 12
top_dr03_random_start_seed2_ARGS := +test=random +records=20000 +resets=2
top_dr03_random_start_seed2_RANDOM_START := mbp_top

TESTS += top_dr03_random_start_seed3
top_dr03_random_start_seed3_TOP := tb_top
top_dr03_random_start_seed3_FILES := dv/tb/tb.f
top_dr03_random_start_seed3_SEED := 13
top_dr03_random_start_seed3_ARGS := +test=random +records=20000 +resets=2
top_dr03_random_start_seed3_RANDOM_START := mbp_top

TESTS += top_vpc_random_seed3
top_vpc_random_seed3_TOP := tb_top
top_vpc_random_seed3_FILES := dv/tb/tb.f
top_vpc_random_seed3_SEED := 6
top_vpc_random_seed3_ARGS := +test=random +indirect_percent=25

# VPC, trace and merge-point tests on a third seed

TESTS += top_vpc_dr05_seed3
top_vpc_dr05_seed3_TOP := tb_top
top_vpc_dr05_seed3_FILES := dv/tb/tb.f
top_vpc_dr05_seed3_SEED := 3
top_vpc_dr05_seed3_ARGS := +test=vpc_dr05

TESTS += top_vpc_dr06_seed3
top_vpc_dr06_seed3_TOP := tb_top
top_vpc_dr06_seed3_FILES := dv/tb/tb.f
top_vpc_dr06_seed3_SEED := 3
top_vpc_dr06_seed3_ARGS := +test=vpc_dr06

TESTS += top_vpc_all_useful_seed3
top_vpc_all_useful_seed3_TOP := tb_top
top_vpc_all_useful_seed3_FILES := dv/tb/tb.f
top_vpc_all_useful_seed3_SEED := 3
top_vpc_all_useful_seed3_ARGS := +test=vpc_all_useful

TESTS += top_vpc_context_seed3
top_vpc_context_seed3_TOP := tb_top
top_vpc_context_seed3_FILES := dv/tb/tb.f
top_vpc_context_seed3_SEED := 3
top_vpc_context_seed3_ARGS := +test=vpc_context

TESTS += top_vpc_same_cycle_seed3
top_vpc_same_cycle_seed3_TOP := tb_top
top_vpc_same_cycle_seed3_FILES := dv/tb/tb.f
top_vpc_same_cycle_seed3_SEED := 3
top_vpc_same_cycle_seed3_ARGS := +test=vpc_same_cycle

TESTS += top_trace_switch_interp_seed3
top_trace_switch_interp_seed3_TOP := tb_top
top_trace_switch_interp_seed3_FILES := dv/tb/tb.f
top_trace_switch_interp_seed3_SEED := 3
top_trace_switch_interp_seed3_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +drop_target

TESTS += top_trace_threaded_interp_seed3
top_trace_threaded_interp_seed3_TOP := tb_top
top_trace_threaded_interp_seed3_FILES := dv/tb/tb.f
top_trace_threaded_interp_seed3_SEED := 3
top_trace_threaded_interp_seed3_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +drop_target

TESTS += top_vpc_trace_switch_interp_off_seed3
top_vpc_trace_switch_interp_off_seed3_TOP := tb_top
top_vpc_trace_switch_interp_off_seed3_FILES := dv/tb/tb.f
top_vpc_trace_switch_interp_off_seed3_SEED := 3
top_vpc_trace_switch_interp_off_seed3_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +vpc_off +drop_target

TESTS += top_vpc_trace_threaded_interp_off_seed3
top_vpc_trace_threaded_interp_off_seed3_TOP := tb_top
top_vpc_trace_threaded_interp_off_seed3_FILES := dv/tb/tb.f
top_vpc_trace_threaded_interp_off_seed3_SEED := 3
top_vpc_trace_threaded_interp_off_seed3_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +vpc_off +drop_target

TESTS += top_mp_dr09_insert_race_seed3
top_mp_dr09_insert_race_seed3_TOP := tb_top
top_mp_dr09_insert_race_seed3_FILES := dv/tb/tb.f
top_mp_dr09_insert_race_seed3_SEED := 3
top_mp_dr09_insert_race_seed3_ARGS := +test=mp_dr09

TESTS += top_mp_dr10_port_rule_seed3
top_mp_dr10_port_rule_seed3_TOP := tb_top
top_mp_dr10_port_rule_seed3_FILES := dv/tb/tb.f
top_mp_dr10_port_rule_seed3_SEED := 3
top_mp_dr10_port_rule_seed3_ARGS := +test=mp_dr10

TESTS += top_mp_older_mispredict_seed3
top_mp_older_mispredict_seed3_TOP := tb_top
top_mp_older_mispredict_seed3_FILES := dv/tb/tb.f
top_mp_older_mispredict_seed3_SEED := 3
top_mp_older_mispredict_seed3_ARGS := +test=mp_older

TESTS += top_mp_window_seed3
top_mp_window_seed3_TOP := tb_top
top_mp_window_seed3_FILES := dv/tb/tb.f
top_mp_window_seed3_SEED := 3
top_mp_window_seed3_ARGS := +test=mp_window

TESTS += top_mp_context_seed3
top_mp_context_seed3_TOP := tb_top
top_mp_context_seed3_FILES := dv/tb/tb.f
top_mp_context_seed3_SEED := 3
top_mp_context_seed3_ARGS := +test=mp_context

TESTS += top_mp_buckets_seed3
top_mp_buckets_seed3_TOP := tb_top
top_mp_buckets_seed3_FILES := dv/tb/tb.f
top_mp_buckets_seed3_SEED := 3
top_mp_buckets_seed3_ARGS := +test=mp_buckets

TESTS += top_mp_throughput_seed3
top_mp_throughput_seed3_TOP := tb_top
top_mp_throughput_seed3_FILES := dv/tb/tb.f
top_mp_throughput_seed3_SEED := 3
top_mp_throughput_seed3_ARGS := +test=mp_throughput

# Walk queue, walk abort and waiting-entry tests on further seeds

TESTS += top_vpc_queue_seed2
top_vpc_queue_seed2_TOP := tb_top
top_vpc_queue_seed2_FILES := dv/tb/tb.f
top_vpc_queue_seed2_SEED := 2
top_vpc_queue_seed2_ARGS := +test=vpc_queue

TESTS += top_vpc_queue_seed3
top_vpc_queue_seed3_TOP := tb_top
top_vpc_queue_seed3_FILES := dv/tb/tb.f
top_vpc_queue_seed3_SEED := 3
top_vpc_queue_seed3_ARGS := +test=vpc_queue

TESTS += top_vpc_walk_flush_seed2
top_vpc_walk_flush_seed2_TOP := tb_top
top_vpc_walk_flush_seed2_FILES := dv/tb/tb.f
top_vpc_walk_flush_seed2_SEED := 2
top_vpc_walk_flush_seed2_ARGS := +test=vpc_walk_flush

TESTS += top_vpc_walk_flush_seed3
top_vpc_walk_flush_seed3_TOP := tb_top
top_vpc_walk_flush_seed3_FILES := dv/tb/tb.f
top_vpc_walk_flush_seed3_SEED := 3
top_vpc_walk_flush_seed3_ARGS := +test=vpc_walk_flush

TESTS += top_vpc_wait_seed4
top_vpc_wait_seed4_TOP := tb_top
top_vpc_wait_seed4_FILES := dv/tb/tb.f
top_vpc_wait_seed4_SEED := 4
top_vpc_wait_seed4_ARGS := +test=vpc_wait

TESTS += top_vpc_wait_seed5
top_vpc_wait_seed5_TOP := tb_top
top_vpc_wait_seed5_FILES := dv/tb/tb.f
top_vpc_wait_seed5_SEED := 5
top_vpc_wait_seed5_ARGS := +test=vpc_wait

TESTS += top_vpc_repair_wait_slot2_seed2
top_vpc_repair_wait_slot2_seed2_TOP := tb_top
top_vpc_repair_wait_slot2_seed2_FILES := dv/tb/tb.f
top_vpc_repair_wait_slot2_seed2_SEED := 2
top_vpc_repair_wait_slot2_seed2_ARGS := +test=vpc_repair_wait +winner=2

TESTS += top_vpc_repair_wait_slot2_seed3
top_vpc_repair_wait_slot2_seed3_TOP := tb_top
top_vpc_repair_wait_slot2_seed3_FILES := dv/tb/tb.f
top_vpc_repair_wait_slot2_seed3_SEED := 3
top_vpc_repair_wait_slot2_seed3_ARGS := +test=vpc_repair_wait +winner=2

TESTS += top_vpc_repair_wait_slot4_seed2
top_vpc_repair_wait_slot4_seed2_TOP := tb_top
top_vpc_repair_wait_slot4_seed2_FILES := dv/tb/tb.f
top_vpc_repair_wait_slot4_seed2_SEED := 2
top_vpc_repair_wait_slot4_seed2_ARGS := +test=vpc_repair_wait +winner=4

TESTS += top_vpc_repair_wait_slot4_seed3
top_vpc_repair_wait_slot4_seed3_TOP := tb_top
top_vpc_repair_wait_slot4_seed3_FILES := dv/tb/tb.f
top_vpc_repair_wait_slot4_seed3_SEED := 3
top_vpc_repair_wait_slot4_seed3_ARGS := +test=vpc_repair_wait +winner=4

TESTS += top_vpc_flush_wait_seed2
top_vpc_flush_wait_seed2_TOP := tb_top
top_vpc_flush_wait_seed2_FILES := dv/tb/tb.f
top_vpc_flush_wait_seed2_SEED := 2
top_vpc_flush_wait_seed2_ARGS := +test=vpc_flush_wait

TESTS += top_vpc_flush_wait_seed3
top_vpc_flush_wait_seed3_TOP := tb_top
top_vpc_flush_wait_seed3_FILES := dv/tb/tb.f
top_vpc_flush_wait_seed3_SEED := 3
top_vpc_flush_wait_seed3_ARGS := +test=vpc_flush_wait

TESTS += top_vpc_off_wait_seed2
top_vpc_off_wait_seed2_TOP := tb_top
top_vpc_off_wait_seed2_FILES := dv/tb/tb.f
top_vpc_off_wait_seed2_SEED := 2
top_vpc_off_wait_seed2_ARGS := +test=vpc_off_wait

TESTS += top_vpc_off_wait_seed3
top_vpc_off_wait_seed3_TOP := tb_top
top_vpc_off_wait_seed3_FILES := dv/tb/tb.f
top_vpc_off_wait_seed3_SEED := 3
top_vpc_off_wait_seed3_ARGS := +test=vpc_off_wait

# Requests that meet

TESTS += top_meet_commit_repair
top_meet_commit_repair_TOP := tb_top
top_meet_commit_repair_FILES := dv/tb/tb.f
top_meet_commit_repair_SEED := 1
top_meet_commit_repair_ARGS := +test=meet_commit_repair

TESTS += top_meet_repair_transfer
top_meet_repair_transfer_TOP := tb_top
top_meet_repair_transfer_FILES := dv/tb/tb.f
top_meet_repair_transfer_SEED := 1
top_meet_repair_transfer_ARGS := +test=meet_repair_transfer

TESTS += top_meet_enables
top_meet_enables_TOP := tb_top
top_meet_enables_FILES := dv/tb/tb.f
top_meet_enables_SEED := 1
top_meet_enables_ARGS := +test=meet_enables

TESTS += top_meet_starve
top_meet_starve_TOP := tb_top
top_meet_starve_FILES := dv/tb/tb.f
top_meet_starve_SEED := 1
top_meet_starve_ARGS := +test=meet_starve

TESTS += top_meet_mpp_clear
top_meet_mpp_clear_TOP := tb_top
top_meet_mpp_clear_FILES := dv/tb/tb.f
top_meet_mpp_clear_SEED := 1
top_meet_mpp_clear_ARGS := +test=meet_mpp_clear

TESTS += top_meet_flush_clear
top_meet_flush_clear_TOP := tb_top
top_meet_flush_clear_FILES := dv/tb/tb.f
top_meet_flush_clear_SEED := 1
top_meet_flush_clear_ARGS := +test=meet_flush_clear

TESTS += top_meet_flush_episode
top_meet_flush_episode_TOP := tb_top
top_meet_flush_episode_FILES := dv/tb/tb.f
top_meet_flush_episode_SEED := 1
top_meet_flush_episode_ARGS := +test=meet_flush_episode

TESTS += top_meet_vpc_write
top_meet_vpc_write_TOP := tb_top
top_meet_vpc_write_FILES := dv/tb/tb.f
top_meet_vpc_write_SEED := 1
top_meet_vpc_write_ARGS := +test=meet_vpc_write

TESTS += top_meet_walk_end
top_meet_walk_end_TOP := tb_top
top_meet_walk_end_FILES := dv/tb/tb.f
top_meet_walk_end_SEED := 1
top_meet_walk_end_ARGS := +test=meet_walk_end

# Instruction prefetch. The traces run with the I-cache tag model, prefetch off and on, and
# print the I-cache figures.

TESTS += top_pf_walk
top_pf_walk_TOP := tb_top
top_pf_walk_FILES := dv/tb/tb.f
top_pf_walk_SEED := 1
top_pf_walk_ARGS := +test=pf_walk

TESTS += top_pf_walk_ready
top_pf_walk_ready_TOP := tb_top
top_pf_walk_ready_FILES := dv/tb/tb.f
top_pf_walk_ready_SEED := 1
top_pf_walk_ready_ARGS := +test=pf_walk +pf_ready_percent=50

TESTS += top_pf_repair
top_pf_repair_TOP := tb_top
top_pf_repair_FILES := dv/tb/tb.f
top_pf_repair_SEED := 1
top_pf_repair_ARGS := +test=pf_repair +pf_ready_percent=75

TESTS += top_pf_refusal
top_pf_refusal_TOP := tb_top
top_pf_refusal_FILES := dv/tb/tb.f
top_pf_refusal_SEED := 1
top_pf_refusal_ARGS := +test=pf_refusal +ic_tags +ic_mshrs=2 +pf_dist=127

TESTS += top_pf_registers
top_pf_registers_TOP := tb_top
top_pf_registers_FILES := dv/tb/tb.f
top_pf_registers_SEED := 1
top_pf_registers_ARGS := +test=pf_registers +pf_ready_percent=50 +ic_tags +ic_mshrs=1

TESTS += top_trace_switch_interp_pf_off
top_trace_switch_interp_pf_off_TOP := tb_top
top_trace_switch_interp_pf_off_FILES := dv/tb/tb.f
top_trace_switch_interp_pf_off_SEED := 1
top_trace_switch_interp_pf_off_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +ic_tags +pf_off +drop_target

TESTS += top_trace_switch_interp_pf_on
top_trace_switch_interp_pf_on_TOP := tb_top
top_trace_switch_interp_pf_on_FILES := dv/tb/tb.f
top_trace_switch_interp_pf_on_SEED := 1
top_trace_switch_interp_pf_on_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +ic_tags +drop_target

TESTS += top_trace_threaded_interp_pf_off
top_trace_threaded_interp_pf_off_TOP := tb_top
top_trace_threaded_interp_pf_off_FILES := dv/tb/tb.f
top_trace_threaded_interp_pf_off_SEED := 1
top_trace_threaded_interp_pf_off_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +ic_tags +pf_off +drop_target

TESTS += top_trace_threaded_interp_pf_on
top_trace_threaded_interp_pf_on_TOP := tb_top
top_trace_threaded_interp_pf_on_FILES := dv/tb/tb.f
top_trace_threaded_interp_pf_on_SEED := 1
top_trace_threaded_interp_pf_on_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +ic_tags +drop_target

# Prefetch ready refused in half the cycles
TESTS += top_trace_switch_interp_pf_ready
top_trace_switch_interp_pf_ready_TOP := tb_top
top_trace_switch_interp_pf_ready_FILES := dv/tb/tb.f
top_trace_switch_interp_pf_ready_SEED := 1
top_trace_switch_interp_pf_ready_ARGS := +test=trace +trace=$(BUILD)/traces/switch_interp.trace +image=$(BUILD)/traces/switch_interp.hex +ic_tags +pf_ready_percent=50 +drop_target

# The prefetch port refused by the I-cache, in short runs and in long ones, and a long I-cache
# latency that fills the FTQ behind the fetch-target port, with the model following every request

TESTS += top_pf_refuse_threaded_interp
top_pf_refuse_threaded_interp_TOP := tb_top
top_pf_refuse_threaded_interp_FILES := dv/tb/tb.f
top_pf_refuse_threaded_interp_SEED := 1
top_pf_refuse_threaded_interp_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace +image=$(BUILD)/traces/threaded_interp.hex +drop_target +pf_refuse=20 +pf_refuse_run=8

TESTS += top_pf_refuse_random
top_pf_refuse_random_TOP := tb_top
top_pf_refuse_random_FILES := dv/tb/tb.f
top_pf_refuse_random_SEED := 1
top_pf_refuse_random_ARGS := +test=random +pf_refuse=20 +pf_refuse_run=16

TESTS += top_pf_fetch_stall
top_pf_fetch_stall_TOP := tb_top
top_pf_fetch_stall_FILES := dv/tb/tb.f
top_pf_fetch_stall_SEED := 2
top_pf_fetch_stall_ARGS := +test=random +icache_latency=40 +pf_refuse=2 +pf_refuse_run=300

TESTS += top_pf_fetch_stall_vpc
top_pf_fetch_stall_vpc_TOP := tb_top
top_pf_fetch_stall_vpc_FILES := dv/tb/tb.f
top_pf_fetch_stall_vpc_SEED := 3
top_pf_fetch_stall_vpc_ARGS := +test=random +indirect_percent=25 +icache_latency=40 +pf_refuse=2 +pf_refuse_run=300

# Model self-test, then a second loop whose exit a tagged table provides
TESTS += model_selftest_bimodal
model_selftest_bimodal_TOP := tb_model
model_selftest_bimodal_FILES := dv/model/tb_model.f
model_selftest_bimodal_SEED := 1
model_selftest_bimodal_ARGS := +bimodal_step
