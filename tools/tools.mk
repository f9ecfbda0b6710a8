# Tool commands

# Versions
tool_versions = \
  echo "simulator:  $$(poppy --version 2>&1 | head -n 1)"; \
  echo "synthesis:  $$(gatesyn --version 2>&1 | head -n 1)"; \
  echo "router:     $$(laypnr -version 2>&1 | head -n 1)"; \
  echo "equivalence: $$(eqcheck --version 2>&1 | head -n 1)"; \
  echo "verilator:  $$(verilator --version 2>&1 | head -n 1)"; \
  echo "slang:      $$(slang --version 2>&1 | head -n 1)"

# Lint
# $(call lint_verilator,FILE_LISTS,TOP,WAIVER_FILE)
lint_verilator = verilator --lint-only -Wall --top-module $(2) $(3) $(addprefix -f ,$(1))

# $(call lint_slang,FILE_LISTS,TOP,WAIVER_FILE)
lint_slang = slang -Wextra -Werror --error-limit=0 --top $(2) -f $(3) $(addprefix -f ,$(1))

# Elaboration with the chip rules of synthesis
# $(call elab_chip,FILE_LIST,TOP,MACRO_FILES,MACRO_MODULES)
elab_chip = gatesyn lint --top $(2) --rules chip --no-latches \
  $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4)) -f $(1)

# Tests under the simulator
# The build step only compiles, so a mutant that breaks the source is told
# apart from one that fails its test.
# $(call test_build_sim,DIR,FILE_LIST,TOP,RANDOM_START_MODULE)
test_build_sim = poppy sim --lint-only -f $(2) --top $(3)

# A run keeps Poppy to one build thread. Its default background build threads
# took about half again the CPU time of a test and shortened no run on a
# loaded machine, where every core already runs a test.
# $(call test_run_sim,DIR,FILE_LIST,TOP,SEED,PLUSARGS,RANDOM_START_MODULE)
test_run_sim = poppy sim --build-threads 1 -f $(2) --top $(3) --seed $(4) \
  $(if $(6),--two-state=random:$(4) --two-state-module $(6)) $(5)

# Gate-level tests under the simulator, with the cells' timing checks and
# path delays off because the netlist carries no delays
# $(call test_build_gate,DIR,FILE_LIST,TOP,RANDOM_START_MODULE)
test_build_gate = $(call test_build_sim,$(1),$(2),$(3),$(4)) -nospecify

# $(call test_run_gate,DIR,FILE_LIST,TOP,SEED,PLUSARGS,RANDOM_START_MODULE)
test_run_gate = $(call test_run_sim,$(1),$(2),$(3),$(4),$(5),$(6)) -nospecify

# Tests under Verilator
# $(call test_build_verilator,DIR,FILE_LIST,TOP,RANDOM_START_MODULE)
test_build_verilator = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  $(if $(4),--x-initial unique --x-assign unique) --build-jobs $(BUILD_JOBS) \
  --top-module $(3) -f $(2) --Mdir $(1)/obj -o $(3)

# $(call test_run_verilator,DIR,FILE_LIST,TOP,SEED,PLUSARGS,RANDOM_START_MODULE)
test_run_verilator = $(1)/obj/$(3) +verilator+seed+$(4) \
  $(if $(6),+verilator+rand+reset+2) $(5)

# A finished Verilator build keeps only its binary: the object files and the
# two precompiled headers of one testbench take up to 400 MB, and a full
# coverage run holds 24 builds.
# $(call test_tidy_verilator,DIR,TOP)
test_tidy_verilator = find $(1)/obj -type f ! -name '$(2)' -delete

# Line, branch and cover-point coverage under Verilator
# The per-cycle C++ is compiled with -O1 and the code that runs once with -O0.
# verilator_large.mk compiles the one huge generated file of the top-level
# testbench with -O0 too, and needs each generated file compiled on its own
# (--output-groups 0) to tell it apart.
# $(call test_build_coverage,DIR,FILE_LIST,TOP,RANDOM_START_MODULE)
test_build_coverage = $(call test_build_verilator,$(1),$(2),$(3),$(4)) \
  --coverage-line --coverage-user --output-groups 0 \
  -MAKEFLAGS '-f $(ROOT)/tools/verilator_large.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'

# $(call test_tidy_coverage,DIR,TOP)
test_tidy_coverage = $(call test_tidy_verilator,$(1),$(2))

# Each run writes its points to coverage.dat in the folder of the test
# $(call test_run_coverage,DIR,FILE_LIST,TOP,SEED,PLUSARGS,RANDOM_START_MODULE,TEST_DIR)
test_run_coverage = $(call test_run_verilator,$(1),$(2),$(3),$(4),$(5),$(6)) \
  +verilator+coverage+file+$(7)/coverage.dat

# $(call coverage_merge,OUTPUT,INPUTS)
coverage_merge = verilator_coverage --write $(1) $(2)

# Sources annotated with the count of every point, for finding a miss
# $(call coverage_annotate,DIR,DATA)
coverage_annotate = verilator_coverage --annotate $(1) --annotate-min 1 $(2)

# Synthesis
# $(call synthesize,FILE_LIST,TOP,SDC,OUT_DIR,LIBERTY,LEF,DONT_USE,RESET,EXCLUDED_FILES)
synthesize = gatesyn $(ROOT)/tools/synth.tcl -top $(2) -f $(1) -sdc $(3) -out $(4) \
  -threads $$(nproc) $(addprefix -lib ,$(5)) $(addprefix -lef ,$(6)) -dont_use '$(strip $(7))' \
  $(if $(8),-reset $(8)) $(addprefix -exclude ,$(9))

# Slack in ps of the layout estimate that synthesis prints at its end
# $(call synth_estimate,LOG)
synth_estimate = sed -n \
  -e 's/.*\[FLOW-040\].* is met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.*\[FLOW-040\].* is missed by \([0-9.]*\) ps.*/-\1/p' $(1) | head -n 1

# Place and route with the layout flow, the router standing in for OpenROAD
# $(call place_and_route,DIR,CONFIG,DESIGN,NETLIST,TARGET)
place_and_route = $(MAKE) --no-print-directory -C $(1) -f $$FLOW_HOME/Makefile \
  DESIGN_CONFIG=$(abspath $(2)) DESIGN_NAME=$(3) SYNTH_NETLIST_FILES=$(abspath $(4)) \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$$(nproc) $(call tree_skew_args,$(3)) $(5)

# Bound the clock tree's skew for a build that sets CLOCK_SKEW_LIMIT_<build>
# (ps), with leaves of CLOCK_LEAF_SIZE_<build> sinks where that is set. Left
# free, laypnr's tree builder spends skew on purpose, and the flow replaces its
# own tree options when CTS_ARGS is set, so the flow's two defaults are
# repeated here.
# $(call tree_skew_args,DESIGN)
tree_skew_leaf = $(if $(CLOCK_LEAF_SIZE_$(1)), -sink_clustering_size $(CLOCK_LEAF_SIZE_$(1)))
tree_skew_args = $(if $(CLOCK_SKEW_LIMIT_$(1)), \
  CTS_ARGS='-sink_clustering_enable -repair_clock_nets -max_skew $(CLOCK_SKEW_LIMIT_$(1))$(call tree_skew_leaf,$(1))')

# Constraint lines that synthesis could not apply, which it only warns about
# $(call synth_constraint_errors,LOG)
synth_constraint_errors = grep -h 'SDC-002' $(1)

# Synthesis of the top's own logic with the units as black boxes, so that
# their ports stay nets
# $(call synthesize_boxed,FILE_LIST,TOP,SDC,OUT_DIR,LIBERTY,LEF,DONT_USE,RESET,EXCLUDED_FILES,UNITS)
synthesize_boxed = $(call synthesize,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8),$(9)) $(addprefix -blackbox ,$(10))

# Segment times of each unit timed alone under its constraints, by the
# router's timer
# $(call crossing_paths,NETLISTS,UNITS,SDC,LIBERTY,OUTPUT)
crossing_paths = CROSSINGS_UNITS='$(strip $(2))' CROSSINGS_NETLIST='$(strip $(1))' CROSSINGS_SDC=$(strip $(3)) \
  CROSSINGS_LIBS='$(strip $(4))' CROSSINGS_OUT=$(strip $(5)) laypnr -exit $(ROOT)/tools/crossings.tcl

# Ports of the named modules, with their directions and bits, as JSON
# $(call port_listing,FILE_LIST,MODULES,OUTPUT)
port_listing = gatesyn ports $(addprefix --top ,$(2)) -o $(3) -f $(1)
