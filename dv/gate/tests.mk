# Gate-level tests

# The file lists are written into the build folder by make gate-netlists
GATE_TESTS :=

# Start from unknown values and leave reset with known control outputs
GATE_TESTS += gate_reset
gate_reset_TOP := tb_gate_reset
gate_reset_FILES := $(GATE_OUT)/reset.f
gate_reset_SEED := 1

# Run the start of the sort trace with every reference-model check on
GATE_TESTS += gate_trace_sort
gate_trace_sort_TOP := tb_top
gate_trace_sort_FILES := $(GATE_OUT)/trace.f
gate_trace_sort_SEED := 1
gate_trace_sort_ARGS := +test=trace +trace=$(BUILD)/traces/sort.trace +image=$(BUILD)/traces/sort.hex \
  +records=$(GATE_TRACE_RECORDS)

# Run the start of the threaded interpreter with every reference-model check
# on. The sort trace has no indirect jump, so only this test starts VPC walks.
GATE_TESTS += gate_trace_threaded_interp
gate_trace_threaded_interp_TOP := tb_top
gate_trace_threaded_interp_FILES := $(GATE_OUT)/trace.f
gate_trace_threaded_interp_SEED := 1
gate_trace_threaded_interp_ARGS := +test=trace +trace=$(BUILD)/traces/threaded_interp.trace \
  +image=$(BUILD)/traces/threaded_interp.hex +records=3000
