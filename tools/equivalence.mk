# Equivalence of routed netlists with the RTL

# EQUIVALENCE_OF=synthesized checks the netlist of make synth-<unit> instead,
# which finds a problem of the setup before the unit is laid out. PNR_OUT and
# SYNTH_OUT can point at another build folder.

EQUIVALENCE_OUT := $(BUILD)/equivalence
EQUIVALENCE_BUILDS ?= $(PNR_BUILDS)
EQUIVALENCE_WALL_S ?= 3600
# The checker stops with no answer at this memory, before the kernel's
# out-of-memory killer ends it or another job on a shared machine.
EQUIVALENCE_RSS_GB ?= 6
EQUIVALENCE_CLOCK := clk_i
EQUIVALENCE_OF ?= routed

# $(call equivalence_netlist,UNIT)
equivalence_netlist = $(if $(filter synthesized,$(EQUIVALENCE_OF)),$(SYNTH_OUT)/$(1)/$(1).v, \
  $(PNR_OUT)/$(1)/results/asap7/$(1)/base/6_final.v)

# $(call equivalence_dir,UNIT)
equivalence_dir = $(EQUIVALENCE_OUT)/$(1)$(if $(filter synthesized,$(EQUIVALENCE_OF)),-synthesized)

# $(call equivalence_job,UNIT)
# The reference is the RTL as written by gatesyn ref, flat, with the macros as
# black boxes compared at their pins, and the unit's synthesis stages serve as
# hints. Registers are free (mode replace), so the proof holds through the
# retiming, merging and buffering of the layout flow.
define equivalence_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(CELL_LIBERTY),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['$(EQUIVALENCE_CLOCK)']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $(EQUIVALENCE_WALL_S)
budget_rss_gb: $(EQUIVALENCE_RSS_GB)
endef

empty :=
space := $(empty) $(empty)
comma := ,

.PHONY: equivalence

equivalence:
	@proved=0; failed=0; failures=""; \
	for build in $(EQUIVALENCE_BUILDS); do \
	  if $(MAKE) --no-print-directory equivalence-$$build; then \
	    proved=$$((proved + 1)); \
	  else \
	    failed=$$((failed + 1)); failures="$$failures $$build"; \
	  fi; \
	done; \
	[ -z "$$failures" ] || echo "equivalence: failed:$$failures"; \
	echo "equivalence: $$proved proved, $$failed failed"; \
	[ $$failed -eq 0 ]

# The netlist and stages are copied in first, so a later run in their build
# folder cannot change them during the proof. The synthesis stages instantiate
# the macros without defining them, and the checker drops a stage that it
# cannot read, so the reference's macro boxes are appended to the copied stages.
equivalence-%: export JOB = $(call equivalence_job,$*)
equivalence-%: FORCE
	@rm -rf $(call equivalence_dir,$*)
	@mkdir -p $(call equivalence_dir,$*)/in
	@echo "equivalence: $* started on the $(EQUIVALENCE_OF) netlist"
	@start=$$(date +%s); dir=$(call equivalence_dir,$*); \
	netlist=$(strip $(call equivalence_netlist,$*)); stages=$(SYNTH_OUT)/$*/stages; \
	if [ ! -s $$netlist ] || [ ! -d $$stages ]; then \
	  echo "equivalence: $* FAILED: no $(EQUIVALENCE_OF) netlist $$netlist or no synthesis stages $$stages"; \
	  exit 1; \
	fi; \
	cp $$netlist $$dir/in/netlist.v; \
	cp -rL $$stages $$dir/in/stages; \
	if ! gatesyn ref --top $* $(addprefix --blackbox ,$(MACRO_MODULES)) --findings $$dir/findings.txt \
	    -o $$dir/in/ref.v -f rtl/$*.f $(MACRO_FILES) > $$dir/ref.log 2>&1; then \
	  tail -n 20 $$dir/ref.log | sed 's/^/  $*: /'; \
	  echo "equivalence: $* FAILED: the reference was not written"; \
	  exit 1; \
	fi; \
	for stage in $$dir/in/stages/*.v; do cat $$dir/in/ref.v.boxes >> $$stage; done; \
	printf '%s\n' "$$JOB" > $$dir/job.yaml; \
	code=0; (cd $$dir && eqcheck --config job.yaml > run.log 2>&1) || code=$$?; \
	verdict=$$(grep -o 'Verdict: .*' $$dir/run.log | tail -n 1); \
	echo "equivalence: $* $${verdict:-no verdict line}"; \
	report=0; python3 $(ROOT)/tools/eqcheck_report.py $$dir/report.json $* || report=1; \
	case $$code in \
	  0) if [ $$report -eq 0 ]; then result=proved; else result="FAILED (no report)"; code=1; fi ;; \
	  1) result="FAILED (not equivalent)" ;; \
	  2) result="FAILED (no answer)" ;; \
	  *) result="FAILED (exit $$code)" ;; \
	esac; \
	echo "equivalence: $* $(EQUIVALENCE_OF) $$result after $$(( $$(date +%s) - start )) s"; \
	if [ $$code -ne 0 ]; then tail -n 20 $$dir/run.log | sed 's/^/  $*: /'; exit 1; fi
