# Maracay-BPU build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.SUFFIXES:
.DELETE_ON_ERROR:

# Design files are named relative to the working folder, so the same
# Makefile also runs on a mutated copy of the tree (see dv/mutants).
ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= build

include $(ROOT)/tools/tools.mk
include dv/tests.mk
-include dv/known_issues.mk
include dv/traces.mk

# Design
TOP := mbp_top
TOP_FILE_LIST := rtl/mbp_top.f
MACRO_FILE_LIST := rtl/macros_sim.f
UNIT_FILE_LISTS := $(filter-out $(TOP_FILE_LIST) $(MACRO_FILE_LIST),$(wildcard rtl/mbp_*.f))
LINT_BUILDS := $(TOP) $(basename $(notdir $(UNIT_FILE_LISTS)))
VERILATOR_WAIVERS := rtl/lint_waivers.vlt
VERILATOR_UNIT_WAIVERS := rtl/lint_waivers_unit.vlt
SLANG_WAIVERS := rtl/lint_waivers.slang

# Macro models are read for their ports only and kept as black boxes
MACRO_FILES = $(shell sed -n 's/^[[:space:]]*\([^-+#/][^[:space:]]*\.s\?v\)[[:space:]]*$$/\1/p' $(MACRO_FILE_LIST))
MACRO_MODULES = $(shell sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$$]*\).*/\1/p' $(MACRO_FILES))

# Tests
TEST_OUT := $(BUILD)/test
VERILATOR_TEST_OUT := $(BUILD)/test-verilator
TEST_TIMEOUT ?= 600
TEST_NEEDS_TRACES ?= 0
TEST_PREREQUISITES := $(if $(filter 1,$(TEST_NEEDS_TRACES)),traces)
SELECT ?= $(TESTS)
RUN_TESTS := $(SELECT)
KNOWN_FAIL_SELECTED := $(filter $(KNOWN_FAIL),$(RUN_TESTS))

.PHONY: all versions lint elab test test-verilator mutants clean FORCE
.DEFAULT_GOAL := all

all: lint elab test

versions:
	@$(tool_versions)

# Lint
lint: $(addprefix lint-verilator.,$(LINT_BUILDS)) $(addprefix lint-slang.,$(LINT_BUILDS))
	@echo "lint: $(words $(LINT_BUILDS)) builds clean"

lint-verilator.%: FORCE
	@mkdir -p $(BUILD)/lint
	@echo "lint: verilator $*"
	@if $(call lint_verilator,rtl/$*.f $(MACRO_FILE_LIST),$*,$(VERILATOR_WAIVERS) \
	    $(if $(filter-out $(TOP),$*),$(VERILATOR_UNIT_WAIVERS))) \
	    > $(BUILD)/lint/$*.verilator.log 2>&1; then \
	  echo "lint: verilator $* clean"; \
	else \
	  cat $(BUILD)/lint/$*.verilator.log; \
	  echo "lint: verilator $* FAILED"; \
	  exit 1; \
	fi

lint-slang.%: FORCE
	@mkdir -p $(BUILD)/lint
	@echo "lint: slang $*"
	@if $(call lint_slang,rtl/$*.f $(MACRO_FILE_LIST),$*,$(SLANG_WAIVERS)) \
	    > $(BUILD)/lint/$*.slang.log 2>&1; then \
	  echo "lint: slang $* clean"; \
	else \
	  cat $(BUILD)/lint/$*.slang.log; \
	  echo "lint: slang $* FAILED"; \
	  exit 1; \
	fi

# Elaboration
elab: FORCE
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) with black boxes $(or $(MACRO_MODULES),(none))"
	@if $(call elab_chip,$(TOP_FILE_LIST),$(TOP),$(MACRO_FILES),$(MACRO_MODULES)) \
	    > $(BUILD)/elab/elab.log 2>&1; then \
	  cat $(BUILD)/elab/elab.log; \
	  echo "elab: $(TOP) clean"; \
	else \
	  cat $(BUILD)/elab/elab.log; \
	  echo "elab: $(TOP) FAILED"; \
	  exit 1; \
	fi

# Tests
# Each test writes its raw result (pass, fail, timeout, no-build,
# no-verdict, bad-registration) to its status file and never stops make,
# so every test runs and the summary counts them.
$(TEST_OUT)/%/status: KIND := sim
$(VERILATOR_TEST_OUT)/%/status: KIND := verilator

define run_test
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "test: $* started ($(KIND), seed $($*_SEED))"
	@start=$$(date +%s); \
	timed_out() { [ $$1 -eq 124 ] || [ $$1 -eq 137 ]; }; \
	if [ -z "$($*_TOP)" ] || [ -z "$($*_FILES)" ] || [ -z "$($*_SEED)" ]; then \
	  result=bad-registration; \
	else \
	  code=0; \
	  timeout -k 10 $(TEST_TIMEOUT) \
	    $(call test_build_$(KIND),$(@D),$($*_FILES),$($*_TOP),$($*_RANDOM_START)) \
	    > $(@D)/build.log 2>&1 || code=$$?; \
	  if timed_out $$code; then result=timeout; \
	  elif [ $$code -ne 0 ]; then result=no-build; \
	  else \
	    timeout -k 10 $(TEST_TIMEOUT) \
	      $(call test_run_$(KIND),$(@D),$($*_FILES),$($*_TOP),$($*_SEED),$($*_ARGS),$($*_RANDOM_START)) \
	      > $(@D)/sim.log 2>&1 || code=$$?; \
	    if timed_out $$code; then result=timeout; \
	    elif [ $$code -ne 0 ]; then result=fail; \
	    elif grep -qE '^FAIL\b' $(@D)/sim.log; then result=fail; \
	    elif grep -qE '^PASS\b' $(@D)/sim.log; then result=pass; \
	    else result=no-verdict; \
	    fi; \
	  fi; \
	fi; \
	echo $$result > $@; \
	label=$$result; \
	if [ -n "$(filter $*,$(KNOWN_FAIL))" ]; then \
	  if [ $$result = pass ]; then label=unexpected-pass; else label="known-fail ($$result)"; fi; \
	fi; \
	echo "test: $* $$label after $$(( $$(date +%s) - start )) s"; \
	if [ $$result != pass ] && [ -z "$(filter $*,$(KNOWN_FAIL))" ]; then \
	  log=$(@D)/sim.log; [ -s $$log ] || log=$(@D)/build.log; \
	  [ -s $$log ] && tail -n 20 $$log | sed 's/^/  $*: /' || true; \
	fi
endef

# Count pass, fail and known-fail from the status files under $(1)
define summarize_tests
	@if [ -z "$(strip $(RUN_TESTS))" ]; then \
	  echo "test: no test is registered in dv/tests.mk"; \
	  echo "0 passed, 0 failed"; \
	  exit 1; \
	fi
	@stray="$(filter-out $(TESTS),$(KNOWN_FAIL) $(RUN_TESTS))"; \
	if [ -n "$$stray" ]; then \
	  echo "test: not registered in dv/tests.mk: $$stray"; \
	  exit 1; \
	fi
	@passed=0; failed=0; skipped=0; failures=""; \
	for name in $(RUN_TESTS); do \
	  result=$$(cat $(1)/$$name/status); \
	  case " $(KNOWN_FAIL) " in *" $$name "*) known=1 ;; *) known=0 ;; esac; \
	  if [ $$known = 1 ]; then \
	    skipped=$$((skipped + 1)); \
	  elif [ "$$result" = pass ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    failures="$$failures $$name($$result)"; \
	  fi; \
	done; \
	[ -z "$$failures" ] || echo "test: failed:$$failures"; \
	line="$$passed passed, $$failed failed"; \
	[ -z "$(KNOWN_FAIL_SELECTED)" ] || line="$$line, $$skipped skipped"; \
	echo "$$line" | tee $(1)/summary.txt; \
	[ $$failed -eq 0 ]
endef

$(TEST_OUT)/%/status: FORCE | $(TEST_PREREQUISITES)
	$(run_test)

$(VERILATOR_TEST_OUT)/%/status: FORCE | $(TEST_PREREQUISITES)
	$(run_test)

test: $(RUN_TESTS:%=$(TEST_OUT)/%/status)
	$(call summarize_tests,$(TEST_OUT))

test-verilator: $(RUN_TESTS:%=$(VERILATOR_TEST_OUT)/%/status)
	$(call summarize_tests,$(VERILATOR_TEST_OUT))

# Mutation testing
mutants:
	@python3 $(ROOT)/dv/mutants/mutate.py --table dv/mutants/mutants.tsv run --build $(BUILD)/mutants

# Show a variable, as in make print-TEST_NEEDS_TRACES
print-%: FORCE
	@echo '$($*)'

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(TEST_OUT) $(VERILATOR_TEST_OUT) $(BUILD)/mutants

FORCE:
