# Program traces

TRACE_PROGRAMS := switch_interp threaded_interp sort hash_probe binary_search large_interp
TRACE_SOURCE := dv/tests/cases/programs
BUILD ?= build
TRACE_DIR := $(BUILD)/traces
TRACE_VENV := $(BUILD)/venv
TRACE_SPIKE_PACKAGE := spike==0.0.5.dev20

RISCV_PREFIX ?= riscv64-unknown-elf-
RISCV_CC := $(RISCV_PREFIX)gcc
SPIKE ?= $(TRACE_VENV)/bin/spike
TRACE_PYTHON ?= python3

# Keep -march explicit because -march=native miscompiles on some hosts
TRACE_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -g \
	-Wall -Wextra -Werror -ffreestanding -fno-builtin \
	-fno-tree-loop-distribute-patterns -nostdlib -nostartfiles -static
TRACE_COMMON := $(TRACE_SOURCE)/crt0.S $(TRACE_SOURCE)/runtime.c
TRACE_HEADERS := $(wildcard $(TRACE_SOURCE)/*.h)
TRACE_LINK := $(TRACE_SOURCE)/link.ld

# Stop a runaway program well past the largest trace
TRACE_INSTRUCTION_LIMIT := 1000000

TRACE_OUTPUTS := $(foreach name,$(TRACE_PROGRAMS),$(TRACE_DIR)/$(name).trace)

# Keep the ELF files and commit logs for debugging
.SECONDARY: $(foreach name,$(TRACE_PROGRAMS),$(TRACE_DIR)/$(name).elf $(TRACE_DIR)/$(name).log)

.PHONY: traces traces-deps traces-tools traces-clean

traces: $(TRACE_OUTPUTS)
	@echo "traces: summary"
	@cat $(TRACE_OUTPUTS:.trace=.stats)
	@echo "traces: PASS, $(words $(TRACE_PROGRAMS)) programs in $(TRACE_DIR)"

# Check the tools before any build
traces-tools:
	@command -v $(RISCV_CC) >/dev/null 2>&1 || \
	  { echo "traces: FAIL: $(RISCV_CC) not found (run make traces-deps)" >&2; exit 1; }
	@test -x $(SPIKE) || \
	  { echo "traces: FAIL: Spike not found at $(SPIKE) (run make traces-deps)" >&2; exit 1; }
	@command -v dtc >/dev/null 2>&1 || \
	  { echo "traces: FAIL: dtc not found, Spike needs it (run make traces-deps)" >&2; exit 1; }

$(TRACE_DIR)/%.elf: $(TRACE_SOURCE)/%.c $(TRACE_COMMON) $(TRACE_HEADERS) $(TRACE_LINK) | traces-tools
	@mkdir -p $(TRACE_DIR)
	@echo "traces: compile $*"
	$(RISCV_CC) $(TRACE_CFLAGS) -T $(TRACE_LINK) -o $@ $(TRACE_COMMON) $< -lgcc

# Run Spike, whose exit status is the program's HTIF exit code
$(TRACE_DIR)/%.log: $(TRACE_DIR)/%.elf | traces-tools
	@echo "traces: run $* on Spike"
	@status=0; \
	  $(SPIKE) --isa=rv64gc --log-commits --instructions=$(TRACE_INSTRUCTION_LIMIT) \
	    $< 2> $@.part || status=$$?; \
	  if [ $$status -ne 0 ]; then \
	    echo "traces: FAIL: $* exited with code $$status on Spike" >&2; \
	    grep -v '^core' $@.part | head -n 5 >&2 || true; exit 1; \
	  fi
	@mv $@.part $@

$(TRACE_DIR)/%.trace $(TRACE_DIR)/%.hex $(TRACE_DIR)/%.stats: $(TRACE_DIR)/%.log $(TRACE_DIR)/%.elf dv/scripts/trace_convert.py
	@echo "traces: convert $*"
	@$(TRACE_PYTHON) dv/scripts/trace_convert.py --name $* --elf $(TRACE_DIR)/$*.elf \
	  --log $< --trace $(TRACE_DIR)/$*.trace.part --image $(TRACE_DIR)/$*.hex \
	  --stats $(TRACE_DIR)/$*.stats
	@mv $(TRACE_DIR)/$*.trace.part $(TRACE_DIR)/$*.trace

# Install the cross compiler, the device-tree compiler and Spike
traces-deps:
	@echo "traces-deps: install gcc-riscv64-unknown-elf and device-tree-compiler"
	apt-get update
	apt-get install -y gcc-riscv64-unknown-elf device-tree-compiler
	@echo "traces-deps: install Spike into $(TRACE_VENV)"
	test -x $(TRACE_VENV)/bin/pip || $(TRACE_PYTHON) -m venv $(TRACE_VENV)
	$(TRACE_VENV)/bin/pip install --quiet $(TRACE_SPIKE_PACKAGE)
	@test -x $(SPIKE) || { echo "traces-deps: FAIL: the package has no spike" >&2; exit 1; }

traces-clean:
	rm -rf $(TRACE_DIR)
