# Registered tests

# Build the program traces before the tests
TEST_NEEDS_TRACES := 1

# A test names its top module (TOP), one file list relative to the repository
# root (FILES) and a seed (SEED), and may add plusargs (ARGS) and a module that
# starts from random register values instead of X (RANDOM_START). It passes
# when the simulator exits with 0 and its log holds a line that starts with
# PASS and none that starts with FAIL.
TESTS :=

TESTS += ram_unit
ram_unit_TOP := tb_ram
ram_unit_FILES := dv/unit/ram/tb.f
ram_unit_SEED := 1

TESTS += tage_unit
tage_unit_TOP := tb_tage
tage_unit_FILES := dv/unit/tage/tb.f
tage_unit_SEED := 1
tage_unit_RANDOM_START := mbp_tage

TESTS += hist_unit
hist_unit_TOP := tb_hist
hist_unit_FILES := dv/unit/hist/tb.f
hist_unit_SEED := 1
hist_unit_RANDOM_START := mbp_hist

TESTS += ras_unit
ras_unit_TOP := tb_ras
ras_unit_FILES := dv/unit/ras/tb.f
ras_unit_SEED := 1
ras_unit_RANDOM_START := mbp_ras

TESTS += ctrl_unit
ctrl_unit_TOP := tb_ctrl
ctrl_unit_FILES := dv/unit/ctrl/tb.f
ctrl_unit_SEED := 1
ctrl_unit_RANDOM_START := mbp_ctrl

TESTS += fetch_gen_unit
fetch_gen_unit_TOP := tb_fetch_gen
fetch_gen_unit_FILES := dv/unit/fetch_gen/tb.f
fetch_gen_unit_SEED := 1
fetch_gen_unit_ARGS := +blocks=20000

TESTS += fetch_gen_unit_random
fetch_gen_unit_random_TOP := tb_fetch_gen
fetch_gen_unit_random_FILES := dv/unit/fetch_gen/tb.f
fetch_gen_unit_random_SEED := 2
fetch_gen_unit_random_ARGS := +blocks=20000
fetch_gen_unit_random_RANDOM_START := mbp_fetch_gen

TESTS += conf_unit
conf_unit_TOP := tb_conf
conf_unit_FILES := dv/unit/conf/tb.f
conf_unit_SEED := 1
conf_unit_RANDOM_START := mbp_conf

TESTS += ftq_unit
ftq_unit_TOP := tb_ftq
ftq_unit_FILES := dv/unit/ftq/tb.f
ftq_unit_SEED := 1
ftq_unit_ARGS := +cycles=20000

TESTS += ftq_unit_random
ftq_unit_random_TOP := tb_ftq
ftq_unit_random_FILES := dv/unit/ftq/tb.f
ftq_unit_random_SEED := 5
ftq_unit_random_ARGS := +cycles=20000
ftq_unit_random_RANDOM_START := mbp_ftq

TESTS += wpb_unit
wpb_unit_TOP := tb_wpb
wpb_unit_FILES := dv/unit/wpb/tb.f
wpb_unit_SEED := 1
wpb_unit_ARGS := +cycles=40000
wpb_unit_RANDOM_START := mbp_wpb

TESTS += wpb_unit_random
wpb_unit_random_TOP := tb_wpb
wpb_unit_random_FILES := dv/unit/wpb/tb.f
wpb_unit_random_SEED := 7
wpb_unit_random_ARGS := +cycles=40000
wpb_unit_random_RANDOM_START := mbp_wpb

TESTS += pf_unit
pf_unit_TOP := tb_pf
pf_unit_FILES := dv/unit/pf/tb.f
pf_unit_SEED := 1
pf_unit_ARGS := +cycles=20000

TESTS += pf_unit_random
pf_unit_random_TOP := tb_pf
pf_unit_random_FILES := dv/unit/pf/tb.f
pf_unit_random_SEED := 2
pf_unit_random_ARGS := +cycles=20000
pf_unit_random_RANDOM_START := mbp_pf

# Reference model self-test through mbp_top
TESTS += model_selftest
model_selftest_TOP   := tb_model
model_selftest_FILES := dv/model/tb_model.f
model_selftest_SEED  := 1

# Prefetch part of the reference model, without the RTL
TESTS += model_pf_selftest
model_pf_selftest_TOP   := tb_model_pf
model_pf_selftest_FILES := dv/model/tb_model_pf.f
model_pf_selftest_SEED  := 1

TESTS += train_unit
train_unit_TOP := tb_train
train_unit_FILES := dv/unit/train/tb.f
train_unit_SEED := 1
train_unit_RANDOM_START := mbp_train

TESTS += train_unit_loops
train_unit_loops_TOP := tb_train
train_unit_loops_FILES := dv/unit/train/tb.f
train_unit_loops_SEED := 1
train_unit_loops_RANDOM_START := mbp_train
train_unit_loops_ARGS := +loops

TESTS += mpt_unit
mpt_unit_TOP := tb_mpt
mpt_unit_FILES := dv/unit/mpt/tb.f
mpt_unit_SEED := 1

TESTS += mpt_unit_random
mpt_unit_random_TOP := tb_mpt
mpt_unit_random_FILES := dv/unit/mpt/tb.f
mpt_unit_random_SEED := 2
mpt_unit_random_RANDOM_START := mbp_mpt

# Top-level tests
include dv/tb/tests.mk

# Proof properties as concurrent assertions, bound into the units
TESTS += checks_ras_unit
checks_ras_unit_TOP := tb_ras
checks_ras_unit_FILES := dv/checks/ras_unit.f
checks_ras_unit_SEED := 1
checks_ras_unit_RANDOM_START := mbp_ras

TESTS += checks_wpb_unit_random
checks_wpb_unit_random_TOP := tb_wpb
checks_wpb_unit_random_FILES := dv/checks/wpb_unit.f
checks_wpb_unit_random_SEED := 7
checks_wpb_unit_random_ARGS := +cycles=40000
checks_wpb_unit_random_RANDOM_START := mbp_wpb

TESTS += checks_mpt_unit_random
checks_mpt_unit_random_TOP := tb_mpt
checks_mpt_unit_random_FILES := dv/checks/mpt_unit.f
checks_mpt_unit_random_SEED := 2
checks_mpt_unit_random_RANDOM_START := mbp_mpt

TESTS += checks_train_unit
checks_train_unit_TOP := tb_train
checks_train_unit_FILES := dv/checks/train_unit.f
checks_train_unit_SEED := 1
checks_train_unit_RANDOM_START := mbp_train

TESTS += checks_ftq_unit
checks_ftq_unit_TOP := tb_ftq
checks_ftq_unit_FILES := dv/checks/ftq_unit.f
checks_ftq_unit_SEED := 1
checks_ftq_unit_ARGS := +cycles=20000

TESTS += checks_ftq_unit_random
checks_ftq_unit_random_TOP := tb_ftq
checks_ftq_unit_random_FILES := dv/checks/ftq_unit.f
checks_ftq_unit_random_SEED := 5
checks_ftq_unit_random_ARGS := +cycles=20000
checks_ftq_unit_random_RANDOM_START := mbp_ftq

TESTS += checks_top_mp_throughput
checks_top_mp_throughput_TOP := tb_top
checks_top_mp_throughput_FILES := dv/checks/top.f
checks_top_mp_throughput_SEED := 1
checks_top_mp_throughput_ARGS := +test=mp_throughput

TESTS += checks_top_trace_sort
checks_top_trace_sort_TOP := tb_top
checks_top_trace_sort_FILES := dv/checks/top.f
checks_top_trace_sort_SEED := 1
checks_top_trace_sort_ARGS := +test=trace +trace=$(BUILD)/traces/sort.trace +image=$(BUILD)/traces/sort.hex

TESTS += checks_top_random_1
checks_top_random_1_TOP := tb_top
checks_top_random_1_FILES := dv/checks/top.f
checks_top_random_1_SEED := 1
checks_top_random_1_ARGS := +test=random

TESTS += checks_top_dr02_same_cycle
checks_top_dr02_same_cycle_TOP := tb_top
checks_top_dr02_same_cycle_FILES := dv/checks/top.f
checks_top_dr02_same_cycle_SEED := 1
checks_top_dr02_same_cycle_ARGS := +test=dr02_same_cycle

TESTS += checks_top_after_commit
checks_top_after_commit_TOP := tb_top
checks_top_after_commit_FILES := dv/checks/top.f
checks_top_after_commit_SEED := 1
checks_top_after_commit_ARGS := +test=after_commit

# Long tests, started first in this order, longest first. A pattern takes every
# seed of a test. The order follows the wall times of a make test run.
LONG_TESTS := top_storm_% top_pf_gain_% top_trace_large_% top_vpc_random% top_vpc_context% \
  top_vpc_trace_% top_vpc_flush_wait% top_trace_% top_pf_walk% top_pf_refusal% \
  top_pf_refuse_% top_pf_fetch_stall% checks_top_% top_vpc_cond_exit% top_vpc_ubtb_write% top_vpc_dr06% \
  top_vpc_same_cycle% top_vpc_latency% top_vpc_wait% top_vpc_repair_wait% top_vpc_queue% \
  top_dispatch_bubbles_% top_mp_throughput% top_mp_late_start% top_vpc_off_wait% top_vpc_walk_flush% \
  top_vpc_all_useful% top_random_% top_dr03_random_start%
