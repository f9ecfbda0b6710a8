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
include $(ROOT)/tools/formal.mk
include dv/tests.mk
-include dv/known_issues.mk
include dv/traces.mk
include formal/proofs.mk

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
VERILATOR_BUILD_OUT := $(BUILD)/verilator-build
COVERAGE_OUT := $(BUILD)/coverage
TEST_TIMEOUT ?= 600
# The coverage build's tests keep the limits they had when its C++ was not optimized
COVERAGE_TEST_TIMEOUT ?= 1800
BUILD_TIMEOUT ?= 3600
BUILD_JOBS ?= 3
TEST_NEEDS_TRACES ?= 0
TEST_PREREQUISITES := $(if $(filter 1,$(TEST_NEEDS_TRACES)),traces)
SELECT ?= $(TESTS)
RUN_TESTS := $(SELECT)
# Start the long tests first, longest first, so that none of them is left to run alone
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
RUN_ORDER := $(call unique,$(foreach pattern,$(LONG_TESTS),$(filter $(pattern),$(RUN_TESTS))) \
  $(filter-out $(LONG_TESTS),$(RUN_TESTS)))
KNOWN_FAIL_SELECTED := $(filter $(KNOWN_FAIL),$(RUN_TESTS))

.PHONY: all versions lint elab test test-verilator coverage coverage-report mutants formal clean FORCE
.DEFAULT_GOAL := all

all: lint elab test

versions:
	@$(tool_versions)
	@$(formal_versions)

# Lint
lint: $(addprefix lint-verilator.,$(LINT_BUILDS)) $(addprefix lint-slang.,$(LINT_BUILDS)) lint-mutants lint-format lint-budgets
	@echo "lint: $(words $(LINT_BUILDS)) builds clean"

# Every SystemVerilog file keeps the formatter's layout
FORMAT_FILES = $(sort $(wildcard rtl/*.sv rtl/*.svh rtl/macros/*.v rtl/macros/*.sv dv/*/*.sv dv/*/*.svh dv/unit/*/*.sv dv/unit/*/*.svh formal/*.sv))

lint-format: FORCE
	@echo "lint: format of $(words $(FORMAT_FILES)) files"
	@bad=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; bad=1; }; \
	done; \
	if [ $$bad -ne 0 ]; then echo "lint: format FAILED (verible-verilog-format --inplace fixes it)"; exit 1; fi; \
	echo "lint: format clean"

# Every port has a budget row and both ends of a crossing agree
lint-budgets: FORCE
	@python3 $(ROOT)/syn/budgets.py check rtl/$(TOP).sv syn/budgets.tsv

# Every mutant row must name its line's current number (mutate.py place fixes them)
lint-mutants: FORCE
	@python3 $(ROOT)/dv/mutants/mutate.py --table dv/mutants/mutants.tsv place --check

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
$(COVERAGE_OUT)/test/%/status: KIND := coverage
$(COVERAGE_OUT)/test/%/status: TEST_TIMEOUT := $(COVERAGE_TEST_TIMEOUT)
# The storm tests run 40,000 instructions with ten resets and every check on
$(TEST_OUT)/top_storm_%/status: TEST_TIMEOUT := 1200
$(COVERAGE_OUT)/test/top_storm_%/status: TEST_TIMEOUT := 3600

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
	  if [ -n "$(SHARED_BUILD)" ]; then \
	    cp $(SHARED_BUILD)/build.log $(@D)/build.log; \
	    code=$$(cat $(SHARED_BUILD)/code); \
	  else \
	    timeout -k 10 $(TEST_TIMEOUT) \
	      $(call test_build_$(KIND),$(@D),$($*_FILES),$($*_TOP),$($*_RANDOM_START)) \
	      > $(@D)/build.log 2>&1 || code=$$?; \
	  fi; \
	  if timed_out $$code; then result=timeout; \
	  elif [ $$code -ne 0 ]; then result=no-build; \
	  else \
	    timeout -k 10 $(TEST_TIMEOUT) \
	      $(call test_run_$(KIND),$(or $(SHARED_BUILD),$(@D)),$($*_FILES),$($*_TOP),$($*_SEED),$($*_ARGS),$($*_RANDOM_START),$(@D)) \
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
	seconds=$$(( $$(date +%s) - start )); \
	echo $$seconds > $(@D)/seconds; \
	label=$$result; \
	if [ -n "$(filter $*,$(KNOWN_FAIL))" ]; then \
	  if [ $$result = pass ]; then label=unexpected-pass; else label="known-fail ($$result)"; fi; \
	fi; \
	echo "test: $* $$label after $$seconds s"; \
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

$(COVERAGE_OUT)/test/%/status: FORCE | $(TEST_PREREQUISITES)
	$(run_test)

# Shared Verilator builds
# The C++ compile of the top-level testbench takes minutes, so the tests of
# one testbench share one build, named after its file list and top module and
# kept apart when the tests start from random register values.
shared_build_name = $(subst /,-,$(basename $($(1)_FILES)))-$($(1)_TOP)$(if $($(1)_RANDOM_START),-random)
BUILT_TESTS := $(foreach test,$(RUN_ORDER),$(if $(and $($(test)_TOP),$($(test)_FILES)),$(test)))
$(foreach test,$(BUILT_TESTS),$(eval BUILD_EXAMPLE.$(call shared_build_name,$(test)) ?= $(test)))

$(VERILATOR_BUILD_OUT)/%/code: KIND := verilator
$(COVERAGE_OUT)/build/%/code: KIND := coverage

define shared_build
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "build: $* started ($(KIND))"
	@start=$$(date +%s); code=0; \
	timeout -k 10 $(BUILD_TIMEOUT) \
	  $(call test_build_$(KIND),$(@D),$($(BUILD_EXAMPLE.$*)_FILES),$($(BUILD_EXAMPLE.$*)_TOP),$($(BUILD_EXAMPLE.$*)_RANDOM_START)) \
	  > $(@D)/build.log 2>&1 || code=$$?; \
	if [ $$code -eq 0 ]; then \
	  $(call test_tidy_$(KIND),$(@D),$($(BUILD_EXAMPLE.$*)_TOP)) >> $(@D)/build.log 2>&1 || code=$$?; \
	fi; \
	echo $$code > $@; \
	if [ $$code -eq 0 ]; then label=done; else label="FAILED ($$code)"; fi; \
	echo "build: $* $$label after $$(( $$(date +%s) - start )) s"
endef

$(VERILATOR_BUILD_OUT)/%/code: FORCE | $(TEST_PREREQUISITES)
	$(shared_build)

$(COVERAGE_OUT)/build/%/code: FORCE | $(TEST_PREREQUISITES)
	$(shared_build)

# Bind each test to its shared build
$(foreach test,$(BUILT_TESTS), \
  $(eval $(VERILATOR_TEST_OUT)/$(test)/status: SHARED_BUILD := $(VERILATOR_BUILD_OUT)/$(call shared_build_name,$(test))) \
  $(eval $(VERILATOR_TEST_OUT)/$(test)/status: $(VERILATOR_BUILD_OUT)/$(call shared_build_name,$(test))/code) \
  $(eval $(COVERAGE_OUT)/test/$(test)/status: SHARED_BUILD := $(COVERAGE_OUT)/build/$(call shared_build_name,$(test))) \
  $(eval $(COVERAGE_OUT)/test/$(test)/status: $(COVERAGE_OUT)/build/$(call shared_build_name,$(test))/code))

# Start the builds first, in the order of their first tests
SHARED_BUILDS := $(call unique,$(foreach test,$(BUILT_TESTS),$(call shared_build_name,$(test))))

test: $(RUN_ORDER:%=$(TEST_OUT)/%/status)
	$(call summarize_tests,$(TEST_OUT))

test-verilator: $(SHARED_BUILDS:%=$(VERILATOR_BUILD_OUT)/%/code) $(RUN_ORDER:%=$(VERILATOR_TEST_OUT)/%/status)
	$(call summarize_tests,$(VERILATOR_TEST_OUT))

# Coverage
# Every test runs again in a Verilator build with line, branch and cover-point
# coverage. The data of every test that ran to its end is merged, including
# known failures, and the RTL's figures are held to the target. A test that
# is not a known failure (KNOWN_FAIL, or VERILATOR_KNOWN_FAIL for a failure
# seen only in the Verilator build) and does not pass, or leaves no data, fails
# the target. A missed figure or cover point fails it too, unless
# dv/known_issues.mk lists the miss with COVERAGE_MISS_KNOWN := 1.
COVERAGE_TARGET := 90
COVERAGE_WAIVERS := dv/coverage_waivers.tsv
COVERAGE_POINTS := rtl/*.sv dv/tb/mbp_tb_cover.sv

# The Verilator build's own known failures count as known failures in its run
coverage coverage-report: KNOWN_FAIL += $(VERILATOR_KNOWN_FAIL)
coverage: $(SHARED_BUILDS:%=$(COVERAGE_OUT)/build/%/code) $(RUN_ORDER:%=$(COVERAGE_OUT)/test/%/status)
	$(call summarize_tests,$(COVERAGE_OUT)/test) || true
	@$(MAKE) --no-print-directory coverage-report

coverage-report: FORCE
	@missing=""; data=""; \
	for name in $(RUN_TESTS); do \
	  if [ -s $(COVERAGE_OUT)/test/$$name/coverage.dat ]; then \
	    data="$$data $(COVERAGE_OUT)/test/$$name/coverage.dat"; \
	  else \
	    missing="$$missing $$name"; \
	  fi; \
	done; \
	echo "coverage: merging the data of $$(echo $$data | wc -w) tests"; \
	[ -z "$$missing" ] || echo "coverage: no data from$$missing"; \
	failed=""; \
	for name in $(RUN_TESTS); do \
	  case " $(KNOWN_FAIL) " in *" $$name "*) continue ;; esac; \
	  result=$$(cat $(COVERAGE_OUT)/test/$$name/status 2>/dev/null || echo missing); \
	  [ "$$result" = pass ] && [ -s $(COVERAGE_OUT)/test/$$name/coverage.dat ] || failed="$$failed $$name"; \
	done; \
	[ -n "$$data" ] || { echo "coverage: FAIL: no coverage data"; exit 1; }; \
	$(call coverage_merge,$(COVERAGE_OUT)/coverage.dat,$$data) > $(COVERAGE_OUT)/merge.log 2>&1 || \
	  { cat $(COVERAGE_OUT)/merge.log; echo "coverage: FAIL: the data did not merge"; exit 1; }; \
	rm -rf $(COVERAGE_OUT)/annotated; \
	$(call coverage_annotate,$(COVERAGE_OUT)/annotated,$(COVERAGE_OUT)/coverage.dat) \
	  > $(COVERAGE_OUT)/annotate.log 2>&1 || \
	  { cat $(COVERAGE_OUT)/annotate.log; echo "coverage: FAIL: the sources were not annotated"; exit 1; }; \
	code=0; \
	python3 $(ROOT)/dv/scripts/coverage_report.py $(COVERAGE_OUT)/coverage.dat \
	  --waivers $(COVERAGE_WAIVERS) --target $(COVERAGE_TARGET) \
	  $(foreach pattern,$(COVERAGE_POINTS),--cover '$(pattern)') --report $(COVERAGE_OUT)/report.txt || code=$$?; \
	if [ -n "$$failed" ]; then \
	  echo "coverage: FAIL: tests that did not pass or left no data:$$failed"; \
	  exit 1; \
	fi; \
	if [ $$code -eq 1 ] && [ "$(COVERAGE_MISS_KNOWN)" = 1 ]; then \
	  echo "coverage: known miss of the coverage target, listed in dv/known_issues.mk"; \
	  exit 0; \
	elif [ $$code -ne 0 ]; then \
	  echo "coverage: FAIL"; \
	  exit 1; \
	fi; \
	echo "coverage: PASS, annotated sources in $(COVERAGE_OUT)/annotated"

# Mutation testing
# Run a subset with make mutants MUTANT_SELECT="m001 m002". The script takes its
# test slots from make's job server, so it is marked recursive.
MUTANT_SELECT ?=
mutants:
	+@python3 $(ROOT)/dv/mutants/mutate.py --table dv/mutants/mutants.tsv run --build $(BUILD)/mutants \
	  $(MUTANT_SELECT)

# Formal proofs
# Each proof writes its result (proved, failed, undecided, timeout, error)
# and never stops make, so every proof runs and the summary counts them.
FORMAL_OUT := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_SELECT ?= $(PROOFS)

$(FORMAL_OUT)/%.result: FORCE
	@rm -rf $(FORMAL_OUT)/$* $@ $(FORMAL_OUT)/$*.log
	@mkdir -p $(FORMAL_OUT)
	@echo "formal: $* started ($($*_FILE)$(if $($*_TASK), task $($*_TASK)))"
	@start=$$(date +%s); code=0; \
	if [ -z "$($*_FILE)" ]; then \
	  result=bad-registration; \
	else \
	  timeout -k 10 $(FORMAL_TIMEOUT) $(call prove,$($*_FILE),$($*_TASK),$(FORMAL_OUT)/$*) \
	    > $(FORMAL_OUT)/$*.log 2>&1 || code=$$?; \
	  done_line=$$($(call proof_done,$(FORMAL_OUT)/$*.log) || true); \
	  case $$code in \
	    0) case "$$done_line" in *'DONE (PASS'*) result=proved ;; *) result=error ;; esac ;; \
	    2) result=failed ;; \
	    4) result=undecided ;; \
	    124|137) result=timeout ;; \
	    *) result=error ;; \
	  esac; \
	fi; \
	echo $$result > $@; \
	label=$$result; \
	if [ -n "$(filter $*,$(FORMAL_KNOWN_FAIL))" ]; then \
	  if [ $$result = proved ]; then label=unexpected-proof; else label="known-fail ($$result)"; fi; \
	fi; \
	echo "formal: $* $$label after $$(( $$(date +%s) - start )) s"; \
	log=$(FORMAL_OUT)/$*.log; \
	if [ $$result != proved ] && [ -z "$(filter $*,$(FORMAL_KNOWN_FAIL))" ] && [ -s $$log ]; then \
	  { grep -E 'failed assertion|ERROR|error:' $$log || true; } | head -n 10 | sed 's/^/  $*: /'; \
	  tail -n 5 $$log | sed 's/^/  $*: /'; \
	fi

formal: $(FORMAL_SELECT:%=$(FORMAL_OUT)/%.result)
	@if [ -z "$(strip $(FORMAL_SELECT))" ]; then echo "formal: no proof is registered"; exit 1; fi
	@stray="$(filter-out $(PROOFS),$(FORMAL_KNOWN_FAIL) $(FORMAL_SELECT))"; \
	if [ -n "$$stray" ]; then echo "formal: not registered in formal/proofs.mk: $$stray"; exit 1; fi
	@proved=0; failed=0; known=0; failures=""; \
	for name in $(FORMAL_SELECT); do \
	  result=$$(cat $(FORMAL_OUT)/$$name.result); \
	  case " $(FORMAL_KNOWN_FAIL) " in \
	    *" $$name "*) known=$$((known + 1)) ;; \
	    *) if [ "$$result" = proved ]; then proved=$$((proved + 1)); \
	       else failed=$$((failed + 1)); failures="$$failures $$name($$result)"; fi ;; \
	  esac; \
	done; \
	[ -z "$$failures" ] || echo "formal: failed:$$failures"; \
	line="formal: $$proved proved, $$failed failed"; \
	[ $$known -eq 0 ] || line="$$line, $$known known to fail"; \
	echo "$$line" | tee $(FORMAL_OUT)/summary.txt; \
	[ $$failed -eq 0 ]

# Synthesis
# Every build is synthesized against the ASAP7 slow corner (RVT, NLDM) with
# the macros as black boxes from their Liberty models. The cell Liberty files
# come first because the first file sets the time unit.
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
CELL_LIBERTY = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBERTY = $(MACRO_MODULES:%=$(ASAP7_DIR)/lib/NLDM/%.lib)
CELL_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
MACRO_LEF = $(MACRO_MODULES:%=$(ASAP7_DIR)/lef/%.lef)
# The layout flow keeps these cells out on ASAP7 to ease routing.
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
CONSTRAINTS := syn/mbp_top.sdc
RESET_INPUT := rst_ni
SYNTH_OUT := $(BUILD)/syn
SYNTH_BUILDS := $(TOP) $(basename $(notdir $(UNIT_FILE_LISTS)))

.PHONY: synth pnr

synth:
	@failed=""; \
	for build in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || failed="$$failed $$build"; \
	done; \
	echo "synth: summary at 2.5 ns, slow corner"; \
	printf 'synth: %-14s %8s %10s %12s %12s  %s\n' build cells 'area um2' 'slack ps' 'estimate ps' 'worst path'; \
	for build in $(SYNTH_BUILDS); do \
	  summary=$(SYNTH_OUT)/$$build/summary.txt; \
	  if [ -s $$summary ]; then \
	    IFS=$$'\t' read -r name cells area slack estimate start end < $$summary; \
	    printf 'synth: %-14s %8s %10s %12s %12s  %s -> %s\n' \
	      $$build $$cells $$area $$slack $$estimate "$$start" "$$end"; \
	  else \
	    printf 'synth: %-14s FAILED\n' $$build; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: failed:$$failed"; exit 1; fi

# Port budgets
# The budget table is written from the segment times of every unit, timed
# alone from its own netlist of make synth-<unit>, joined by the wiring of a
# synthesis of the top with the units as black boxes. Delete build/syn/budgets
# to synthesize the wiring again.
BUDGETS := syn/budgets.tsv
BUDGET_UNITS = $(basename $(notdir $(UNIT_FILE_LISTS)))
BUDGET_UNIT_NETLISTS = $(foreach unit,$(BUDGET_UNITS),$(SYNTH_OUT)/$(unit)/$(unit).v)
BUDGET_OUT := $(SYNTH_OUT)/budgets

.PHONY: budgets
$(BUDGET_OUT)/$(TOP).v:
	@rm -rf $(BUDGET_OUT)
	@mkdir -p $(BUDGET_OUT)
	@echo "budgets: synthesizing the wiring of $(TOP) with the units as black boxes"
	@$(call synthesize_boxed,$(TOP_FILE_LIST),$(TOP),$(CONSTRAINTS),$(BUDGET_OUT),$(CELL_LIBERTY) $(MACRO_LIBERTY), \
	  $(CELL_LEF) $(MACRO_LEF),$(DONT_USE_CELLS),$(RESET_INPUT),$(MACRO_FILES), \
	  $(basename $(notdir $(UNIT_FILE_LISTS)))) > $(BUDGET_OUT)/synth.log 2>&1 || \
	  { tail -n 20 $(BUDGET_OUT)/synth.log; echo "budgets: synthesis FAILED"; exit 1; }
	@grep '^synth:' $(BUDGET_OUT)/synth.log

budgets: $(BUDGET_OUT)/$(TOP).v
	@missing="$(filter-out $(wildcard $(BUDGET_UNIT_NETLISTS)),$(BUDGET_UNIT_NETLISTS))"; \
	if [ -n "$$missing" ]; then echo "budgets: no unit netlist, run make synth-<unit> first:$$missing"; exit 1; fi
	@$(call port_listing,$(TOP_FILE_LIST),$(BUDGET_UNITS),$(BUDGET_OUT)/ports.json) \
	  > $(BUDGET_OUT)/ports.log 2>&1 || { cat $(BUDGET_OUT)/ports.log; echo "budgets: port listing FAILED"; exit 1; }
	@python3 syn/budgets.py glue $< $(TOP) > $(BUDGET_OUT)/glue.v
	@echo "budgets: timing the segments of $(words $(BUDGET_UNITS)) units alone"
	@$(call crossing_paths,$(BUDGET_UNIT_NETLISTS),$(BUDGET_UNITS),$(CONSTRAINTS), \
	  $(CELL_LIBERTY) $(MACRO_LIBERTY),$(BUDGET_OUT)/segments.tsv) \
	  > $(BUDGET_OUT)/crossings.log 2>&1 || { tail -n 20 $(BUDGET_OUT)/crossings.log; echo "budgets: timing FAILED"; exit 1; }
	@grep '^crossings:' $(BUDGET_OUT)/crossings.log
	@python3 syn/budgets.py table rtl/$(TOP).sv $(BUDGET_OUT)/ports.json $(BUDGET_OUT)/glue.v $(BUDGETS) \
	  --segments $(BUDGET_OUT)/segments.tsv

synth-%: FORCE
	@rm -rf $(SYNTH_OUT)/$*
	@mkdir -p $(SYNTH_OUT)/$*
	@if [ ! -f rtl/$*.f ]; then echo "synth: $* has no file list rtl/$*.f"; exit 1; fi
	@echo "synth: $* started"
	@start=$$(date +%s); code=0; \
	$(call synthesize,rtl/$*.f,$*,$(CONSTRAINTS),$(SYNTH_OUT)/$*,$(CELL_LIBERTY) $(MACRO_LIBERTY), \
	  $(CELL_LEF) $(MACRO_LEF),$(DONT_USE_CELLS),$(RESET_INPUT),$(MACRO_FILES)) \
	  > $(SYNTH_OUT)/$*/synth.log 2>&1 || code=$$?; \
	grep '^synth:' $(SYNTH_OUT)/$*/synth.log || true; \
	estimate=$$($(call synth_estimate,$(SYNTH_OUT)/$*/synth.log)); \
	if $(call synth_constraint_errors,$(SYNTH_OUT)/$*/synth.log); then \
	  echo "synth: $* has constraint lines that were not applied"; \
	  code=1; \
	fi; \
	if [ $$code -ne 0 ] || [ ! -s $(SYNTH_OUT)/$*/summary.txt ] || [ -z "$$estimate" ]; then \
	  rm -f $(SYNTH_OUT)/$*/summary.txt; \
	  tail -n 30 $(SYNTH_OUT)/$*/synth.log | sed 's/^/  $*: /'; \
	  echo "synth: $* FAILED after $$(( $$(date +%s) - start )) s"; \
	  exit 1; \
	fi; \
	sed -i "s/\t/\t$$estimate\t/4" $(SYNTH_OUT)/$*/summary.txt; \
	echo "synth: $* slack by the layout estimate $$estimate ps"; \
	echo "synth: $* done after $$(( $$(date +%s) - start )) s, reports in $(SYNTH_OUT)/$*"

# Gate-level tests
# The top holds nothing but wiring, so its gate-level model is the top's RTL
# with every unit replaced by the unit's synthesized netlist, beside the
# macros' behavioural models and the ASAP7 cell models. The reference model
# binds to the top's wires as in the RTL tests. The unit checkers of dv/checks
# and the testbench's training backlog probe (left out under MBP_GATE_NETLIST)
# read the units' internal signals, so the gate-level tests run without them.
GATE_OUT := $(BUILD)/gate
GATE_TEST_OUT := $(GATE_OUT)/test
GATE_UNITS := $(filter-out $(TOP),$(SYNTH_BUILDS))
GATE_TRACE_RECORDS ?= 28000
# A gate-level trace runs far slower than the RTL, so its limit is its own.
GATE_TEST_TIMEOUT ?= 2400
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

include dv/gate/tests.mk

.PHONY: gate gate-netlists

gate: $(GATE_TESTS:%=$(GATE_TEST_OUT)/%/status)
	@passed=0; failed=0; failures=""; \
	for name in $(GATE_TESTS); do \
	  if [ "$$(cat $(GATE_TEST_OUT)/$$name/status)" = pass ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); failures="$$failures $$name"; \
	  fi; \
	done; \
	[ -z "$$failures" ] || echo "gate: failed:$$failures"; \
	echo "gate: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(GATE_TEST_OUT)/%/status: KIND := gate
$(GATE_TEST_OUT)/%/status: TEST_TIMEOUT = $(GATE_TEST_TIMEOUT)
$(GATE_TEST_OUT)/%/status: FORCE | $(TEST_PREREQUISITES) gate-netlists
	$(run_test)

# Write the file lists once every unit is synthesized
gate-netlists: $(addprefix synth-,$(GATE_UNITS))
	@mkdir -p $(GATE_OUT)
	@if [ -z "$(ASAP7_CELL_MODELS)" ]; then echo "gate: no ASAP7 cell models found"; exit 1; fi
	@{ echo '+incdir+rtl'; echo '+define+MBP_GATE_NETLIST'; echo rtl/mbp_pkg.sv; \
	  printf '%s\n' $(ASAP7_CELL_MODELS) $(MACRO_FILES); \
	  printf '$(SYNTH_OUT)/%s/%s.v\n' $(foreach unit,$(GATE_UNITS),$(unit) $(unit)); \
	  echo rtl/mbp_top.sv; } > $(GATE_OUT)/design.f
	@printf -- '-f %s\n+incdir+dv/tb\n%s\n' $(GATE_OUT)/design.f dv/gate/tb_gate_reset.sv > $(GATE_OUT)/reset.f
	@printf -- '-f %s\n-f %s\n' $(GATE_OUT)/design.f dv/tb/bench.f > $(GATE_OUT)/trace.f
	@echo "gate: file lists of $(words $(GATE_UNITS)) unit netlists in $(GATE_OUT)"

# Place and route
# The whole design is past 40,000 cells, so the release run takes the units
# one by one, each from the same flow settings and constraints. A unit passes
# with every net routed, no router DRC violation and no negative setup or hold
# slack at either corner.
PNR_OUT := $(BUILD)/pnr
PNR_BUILDS ?= $(basename $(notdir $(UNIT_FILE_LISTS)))

# Keep the FTQ's clock tree balanced to 60 ps. Left free, the tree clocks the
# registers about 260 ps behind the 13 macros, so the register outputs miss
# their port budgets and the input paths into the entry flops miss hold.
CLOCK_SKEW_LIMIT_mbp_ftq := 60

# Keep the TAGE unit's clock tree balanced to 30 ps with leaves of 50 sinks.
# Left free, the tree clocked its 36 macros about 200 ps ahead of its
# registers, which every output path from a register lost.
CLOCK_SKEW_LIMIT_mbp_tage := 30
CLOCK_LEAF_SIZE_mbp_tage := 50

# Keep the main BTB's clock tree balanced in the same way. Left free, it
# clocked the eight macros at 190 to 280 ps and registers up to 424 ps, so the
# bank selects of the lookup response left their registers 120 ps behind the
# macro data.
CLOCK_SKEW_LIMIT_mbp_btb := 30
CLOCK_LEAF_SIZE_mbp_btb := 50

pnr:
	@failed=""; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || failed="$$failed $$build"; \
	done; \
	echo "pnr: summary at 2.5 ns, slow (WC) and fast (BC) corners, slack in ps"; \
	printf 'pnr: %-14s %8s %6s %10s %9s %9s %9s %9s %5s %9s %6s %8s %8s  %s\n' build cells macros 'area um2' \
	  'WC setup' 'WC hold' 'BC setup' 'BC hold' DRC unrouted 'hold buffers' 'WC tree' 'BC tree' result; \
	for build in $(PNR_BUILDS); do \
	  if [ -s $(PNR_OUT)/$$build/summary.tsv ]; then \
	    IFS=$$'\t' read -r name cells macros area wc_setup wc_hold bc_setup bc_hold drc unrouted hold \
	      wc_tree bc_tree result < $(PNR_OUT)/$$build/summary.tsv; \
	    printf 'pnr: %-14s %8s %6s %10s %9s %9s %9s %9s %5s %9s %6s %8s %8s  %s\n' $$build $$cells $$macros $$area \
	      $$wc_setup $$wc_hold $$bc_setup $$bc_hold $$drc $$unrouted $$hold $$wc_tree $$bc_tree "$$result"; \
	  else \
	    printf 'pnr: %-14s FAILED before sign-off\n' $$build; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

pnr-%: synth-%
	@rm -rf $(PNR_OUT)/$*
	@mkdir -p $(PNR_OUT)/$*
	@echo "pnr: $* started"
	@start=$$(date +%s); code=0; \
	$(call place_and_route,$(PNR_OUT)/$*,syn/config.mk,$*,$(SYNTH_OUT)/$*/$*.v,finish) \
	  2>&1 | tee $(PNR_OUT)/$*/pnr.log | { grep --line-buffered -E '^(Running|pnr:)' || true; } || code=$$?; \
	if [ $$code -ne 0 ]; then \
	  tail -n 30 $(PNR_OUT)/$*/pnr.log | sed 's/^/  $*: /'; \
	  echo "pnr: $* FAILED after $$(( $$(date +%s) - start )) s"; \
	  exit 1; \
	fi; \
	if ! python3 syn/signoff.py $(PNR_OUT)/$* $*; then \
	  echo "pnr: $* FAILED sign-off after $$(( $$(date +%s) - start )) s"; \
	  exit 1; \
	fi; \
	echo "pnr: $* passed after $$(( $$(date +%s) - start )) s, results in $(PNR_OUT)/$*"

# Equivalence of the routed netlists with the RTL
include $(ROOT)/tools/equivalence.mk

# Continuous integration
# Every step runs beside the others as a make of its own under this make's job
# server, so the steps share its job slots. Each line a step prints starts with
# the step's name. A failed step does not stop the others.
CI_OUT := $(BUILD)/ci
CI_STEPS := coverage test mutants formal lint elab

.PHONY: ci test-times

$(CI_OUT)/%.result: FORCE
	@mkdir -p $(CI_OUT)
	@echo "ci: $* started"
	+@start=$$(date +%s); code=0; \
	$(MAKE) -k --no-print-directory $* 2>&1 | sed -u 's/^/[$*] /' || code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 0 ]; then result=passed; else result=FAILED; fi; \
	echo "$$result $$seconds" > $@; \
	echo "ci: $* $$result after $$seconds s"

ci: $(CI_STEPS:%=$(CI_OUT)/%.result)
	@echo "ci: result and wall time of each step"
	@failed=""; \
	for step in $(CI_STEPS); do \
	  read -r result seconds < $(CI_OUT)/$$step.result; \
	  printf 'ci: %-9s %-7s %6s s\n' $$step $$result $$seconds; \
	  [ $$result = passed ] || failed="$$failed $$step"; \
	done; \
	$(MAKE) --no-print-directory test-times; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed"; exit 1; fi

# Ten longest tests of each simulator, from the wall time that each test wrote
test-times:
	@for dir in $(TEST_OUT) $(COVERAGE_OUT)/test $(VERILATOR_TEST_OUT); do \
	  [ -n "$$(ls $$dir/*/seconds 2>/dev/null)" ] || continue; \
	  echo "times: ten longest tests in $$dir"; \
	  for file in $$dir/*/seconds; do \
	    name=$${file%/seconds}; \
	    printf '%6s s  %s\n' "$$(cat $$file)" "$${name##*/}"; \
	  done | sort -n -r | sed -n '1,10p' | sed 's/^/times: /'; \
	done

# Show a variable, as in make print-TEST_NEEDS_TRACES
print-%: FORCE
	@echo '$($*)'

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(TEST_OUT) $(VERILATOR_TEST_OUT) $(VERILATOR_BUILD_OUT) \
	  $(COVERAGE_OUT) $(BUILD)/mutants $(FORMAL_OUT)

FORCE:
