# =============================================================================
# equiv.mk : eqcheck of synthesized netlists against their RTL
# =============================================================================

# =============================================================================
# Design
# =============================================================================
# One check takes the netlist and the inner stages of one synthesis run
# (EQUIV_DIR) and proves it against a reference written from the RTL of the
# same file list. Macros and the modules of EQUIV_BOXES are compared at their
# pins.
EQUIV_TOP     ?= $(SYNTH_TOP)
EQUIV_DIR     ?= $(SYNTH_BUILD)/$(EQUIV_TOP)
EQUIV_FILES   ?= $(SYNTH_SOURCE)/$(FILELIST)
EQUIV_NETLIST ?= $(EQUIV_DIR)/$(EQUIV_TOP).v
EQUIV_STAGES  ?= $(EQUIV_DIR)/stages
EQUIV_BOXES   ?=
EQUIV_OUT      = $(EQUIV_DIR)/equiv

# Units with a clock gate have a second clock behind it, and the control rule
# refuses any such netlist. It is turned off there, so glitches on the gated
# clock and crossings between the clocks are then not checked.
EQUIV_GATED ?= 0

# =============================================================================
# Limits
# =============================================================================
EQUIV_WALL    ?= 2400
EQUIV_THREADS ?= 2
EQUIV_MEMORY  ?= 9663676416

# =============================================================================
# Runs
# =============================================================================
# The units of make synth-units and make synth-stc-units and the parts of
# make synth, smallest first. A part that stands in the top as a box has its
# own check.
EQUIV_RUNS := yf_regs yf_bch_hd_word yf_bch_hd_stc yf_ingress yf_txfrm yf_brd_enc yf_stc_enc yf_egress \
              yf_siso yf_rxfrm
EQUIV_FILES_yf_siso        = $(SYNTH_SOURCE)/$(FILELIST)
EQUIV_FILES_yf_bch_hd_word = $(SYNTH_SOURCE)/$(FILELIST)
EQUIV_GATED_yf_siso        = 1
EQUIV_GATED_yf_bch_hd_stc  = 1

.PHONY: equiv equiv-one equiv-%

equiv:
	@failed=0; \
	for run in $(EQUIV_RUNS); do \
	  $(MAKE) --no-print-directory equiv-$$run || failed=$$((failed + 1)); \
	done; \
	echo "equiv: $$failed of $(words $(EQUIV_RUNS)) failed"; \
	(( failed == 0 ))

equiv-%:
	@$(MAKE) --no-print-directory equiv-one EQUIV_TOP=$* \
	  EQUIV_FILES=$(or $(EQUIV_FILES_$*),$(SYNTH_BUILD)/$*.f) EQUIV_GATED=$(or $(EQUIV_GATED_$*),0)

equiv-one: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))
	@for tool in $(SYNTH_TOOL) eqcheck prlimit; do \
	  command -v $$tool > /dev/null || { echo "equiv: $$tool not found"; exit 1; }; done
	@for file in $(EQUIV_NETLIST) $(EQUIV_FILES) $(EQUIV_STAGES)/ladder.txt; do \
	  test -f $$file || { echo "equiv: FAILED, missing $$file"; exit 1; }; done
	@rm -rf $(EQUIV_OUT); mkdir -p $(EQUIV_OUT)/in
	@echo "equiv: $(EQUIV_TOP) from $(EQUIV_NETLIST)$(if $(EQUIV_BOXES), with boxes $(EQUIV_BOXES))"

	@# Reference from the RTL, with the macros and boxes left as boxes
	@$(SYNTH_TOOL) ref --top $(EQUIV_TOP) $(addprefix --lib ,$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))) \
	  $(addprefix --blackbox ,$(SYNTH_MACROS) $(EQUIV_BOXES)) $(if $(EQUIV_BOXES),--boxes-by-parameters) \
	  --findings $(EQUIV_OUT)/in/findings.txt -o $(EQUIV_OUT)/in/ref.v -F $(EQUIV_FILES) \
	  > $(EQUIV_OUT)/ref.log 2>&1 || { tail -20 $(EQUIV_OUT)/ref.log; echo "equiv: FAILED, no reference"; exit 1; }
	@! grep -E '^(stop|x|z|undriven|latch|full_case|parallel_case) ' $(EQUIV_OUT)/in/findings.txt || { \
	  echo "equiv: FAILED, the reference has findings that this job does not allow"; exit 1; }

	@# The checker refuses links and inputs in its own folder, so the netlist
	@# and stages are copied one folder below it.
	@cp $(EQUIV_NETLIST) $(EQUIV_OUT)/in/net.v
	@cp -r $(EQUIV_STAGES) $(EQUIV_OUT)/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(EQUIV_TOP)'"; \
	   echo "verilog_design2_top: '$(EQUIV_TOP)'"; \
	   echo "liberty_files: [$$(for lib in $(abspath $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))); do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   if (( $(EQUIV_GATED) )); then echo "control_rule: off"; fi; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQUIV_WALL)"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "report_json: 'report.json'"; } > $(EQUIV_OUT)/job.yaml

	@status=0; \
	(cd $$(realpath $(EQUIV_OUT)) && prlimit --as=$(EQUIV_MEMORY) eqcheck --config job.yaml) \
	  > $(EQUIV_OUT)/eqcheck.log 2>&1 || status=$$?; \
	verdict=$$(grep -o 'Verdict: .*' $(EQUIV_OUT)/eqcheck.log | tail -1); \
	echo "$(EQUIV_TOP) exit $$status $${verdict:-no verdict}" > $(EQUIV_OUT)/result.txt; \
	if (( status != 0 )); then \
	  tail -5 $(EQUIV_OUT)/eqcheck.log; \
	  echo "equiv: FAILED, $(EQUIV_TOP) exit $$status ($(EQUIV_OUT)/eqcheck.log)"; exit 1; fi; \
	echo "equiv: $(EQUIV_TOP) equivalent, $${verdict:-no verdict}"
