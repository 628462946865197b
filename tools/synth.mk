# =============================================================================
# synth.mk : gatesyn synthesis and OpenSTA timing of the flow
# =============================================================================

# =============================================================================
# Design and constraints
# =============================================================================
SYNTH_TOOL  := gatesyn
SYNTH_TOP   ?= $(TOP)
SYNTH_FILES ?= $(FILELIST)
SYNTH_RESET ?= i_rst_n
SYNTH_DIR    = build/synth/$(SYNTH_TOP)

# The top has its own port budgets. A unit alone takes the unit constraints.
SYNTH_SDC ?= $(if $(filter yf_top,$(SYNTH_TOP)),syn/yf_top.sdc,syn/yf_unit.sdc)

# Clock of the requirements in the time unit of the libraries (ps). The run
# stops if the constraints give another period.
SYNTH_PERIOD := 1739

# =============================================================================
# Run limits
# =============================================================================
SYNTH_THREADS ?= $(shell nproc)
SYNTH_TIMEOUT ?= 1200

# =============================================================================
# Libraries
# =============================================================================
# ASAP7 RVT, NLDM. Setup is timed at the slow corner, hold at the fast one.
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_LIBS_SS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYNTH_LIBS_FF := \
  asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz

# OpenSTA reads plain Liberty only, so every file is unpacked once.
SYNTH_LIB_OUT := build/synth/lib
SYNTH_PLAIN   = $(addprefix $(SYNTH_LIB_OUT)/,$(patsubst %.gz,%,$(1)))

$(SYNTH_LIB_OUT)/%.lib:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_LIB_OUT)
	@if test -f $(SYNTH_LIB_DIR)/$*.lib.gz; then \
	  gzip -dc $(SYNTH_LIB_DIR)/$*.lib.gz > $@.part; \
	elif test -f $(SYNTH_LIB_DIR)/$*.lib; then \
	  cp $(SYNTH_LIB_DIR)/$*.lib $@.part; \
	else \
	  echo "synth: missing library $(SYNTH_LIB_DIR)/$*.lib(.gz)"; exit 1; \
	fi
	@mv $@.part $@

# =============================================================================
# Units
# =============================================================================
# Each unit alone reads the package and the common cells ahead of its own
# list, which holds only its sources.
SYNTH_UNITS := \
  yf_txfrm:rtl/tx/yf_txfrm.f \
  yf_brd_enc:rtl/tx/yf_brd_enc.f \
  yf_ingress:rtl/tx/yf_ingress.f \
  yf_regs:rtl/regs/yf_regs.f

# =============================================================================
# Synthesis and timing
# =============================================================================
.PHONY: synth synth-units

synth: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS) $(SYNTH_LIBS_FF))
	@for tool in $(SYNTH_TOOL) sta timeout; do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; done
	@for file in $(SYNTH_FILES) $(SYNTH_SDC) tools/synth.tcl; do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP) from $(SYNTH_FILES) with $(SYNTH_SDC)"

	@# Synthesis at the slow corner
	@status=0; \
	timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) tools/synth.tcl top=$(SYNTH_TOP) \
	  files=$(SYNTH_FILES) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
	  period=$(SYNTH_PERIOD) reset=$(SYNTH_RESET) threads=$(SYNTH_THREADS) \
	  libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))" \
	  > $(SYNTH_DIR)/synth.log 2>&1 || status=$$?; \
	if (( status == 124 )); then \
	  echo "synth: FAILED, stopped after $(SYNTH_TIMEOUT) s ($(SYNTH_DIR)/synth.log)"; exit 1; fi; \
	if (( status != 0 )) || grep -q '^ERROR' $(SYNTH_DIR)/synth.log; then \
	  tail -20 $(SYNTH_DIR)/synth.log; \
	  echo "synth: FAILED ($(SYNTH_DIR)/synth.log)"; exit 1; fi
	@grep -E '^Warning' $(SYNTH_DIR)/synth.log || true

	@# Setup at the slow corner and hold at the fast corner, on the netlist
	@for corner in ss ff; do \
	  if [[ $$corner == ss ]]; then libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))"; \
	  else libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_FF))"; fi; \
	  { for lib in $$libs; do echo "read_liberty $$lib"; done; \
	    echo "read_verilog $(SYNTH_DIR)/$(SYNTH_TOP).v"; \
	    echo "link_design $(SYNTH_TOP)"; \
	    echo "read_sdc $(SYNTH_SDC)"; \
	    echo "report_checks -path_delay max -group_path_count 5 -digits 1"; \
	    echo "report_checks -path_delay min -group_path_count 5 -digits 1"; \
	    echo "report_worst_slack -max -digits 1"; \
	    echo "report_tns -max -digits 1"; \
	    echo "report_worst_slack -min -digits 1"; \
	    echo "report_tns -min -digits 1"; \
	    echo "exit"; } > $(SYNTH_DIR)/sta_$$corner.tcl; \
	  timeout $(SYNTH_TIMEOUT) sta -no_init -no_splash -exit $(SYNTH_DIR)/sta_$$corner.tcl \
	    > $(SYNTH_DIR)/sta_$$corner.rpt 2>&1 \
	    || { tail -20 $(SYNTH_DIR)/sta_$$corner.rpt; echo "synth: FAILED, timing at $$corner"; exit 1; }; \
	  if grep -E '^(Error|Warning)' $(SYNTH_DIR)/sta_$$corner.rpt | grep -v '^Warning 1212:'; then \
	    echo "synth: FAILED, timing at $$corner ($(SYNTH_DIR)/sta_$$corner.rpt)"; exit 1; fi; \
	done

	@# Summary, which fails on any figure that cannot be read
	@results=$(SYNTH_DIR)/results.rpt; \
	cells=$$(awk '$$1 == "cells" {print $$2}' $$results); \
	registers=$$(awk '$$1 == "registers" {print $$2}' $$results); \
	area=$$(awk '$$1 == "area" {print $$2}' $$results); \
	wns=$$(awk '$$1 == "worst" && $$2 == "slack" {print $$3}' $$results); \
	tns=$$(awk '$$1 == "total" && $$3 == "slack" {print $$4}' $$results); \
	estimate=$$(sed -nE 's/.*FLOW-040.* is met with ([0-9.]+) ps to spare.*/\1/p; s/.*FLOW-040.* is missed by ([0-9.]+) ps.*/-\1/p' \
	  $(SYNTH_DIR)/synth.log); \
	start=$$(awk '/^Startpoint/ {sub(/,$$/, "", $$2); print $$2; exit}' $(SYNTH_DIR)/timing.rpt); \
	end=$$(awk '/^Endpoint/ {sub(/,$$/, "", $$2); print $$2; exit}' $(SYNTH_DIR)/timing.rpt); \
	depth=$$(awk '/^Endpoint/ {n++} n == 1 && /\(.*\)/ && !/arrival at/ {c++} END {print c + 0}' \
	  $(SYNTH_DIR)/timing.rpt); \
	ss_setup=$$(awk '$$1 == "worst" && $$3 == "max" {print $$4}' $(SYNTH_DIR)/sta_ss.rpt); \
	ss_setup_tns=$$(awk '$$1 == "tns" && $$2 == "max" {print $$3}' $(SYNTH_DIR)/sta_ss.rpt); \
	ff_hold=$$(awk '$$1 == "worst" && $$3 == "min" {print $$4}' $(SYNTH_DIR)/sta_ff.rpt); \
	ff_hold_tns=$$(awk '$$1 == "tns" && $$2 == "min" {print $$3}' $(SYNTH_DIR)/sta_ff.rpt); \
	for value in "$$cells" "$$registers" "$$area" "$$wns" "$$tns" "$$estimate" "$$start" "$$end" \
	             "$$ss_setup" "$$ss_setup_tns" "$$ff_hold" "$$ff_hold_tns"; do \
	  [[ -n $$value && $$value != none ]] || { \
	    echo "synth: FAILED, a figure is missing from the reports of $(SYNTH_DIR)"; exit 1; }; \
	done; \
	(( depth > 0 )) || { echo "synth: FAILED, no critical path in $(SYNTH_DIR)/timing.rpt"; exit 1; }; \
	{ printf '%-22s %s\n' top $(SYNTH_TOP) cells $$cells registers $$registers area_um2 $$area \
	    setup_wns_ps $$wns setup_tns_ps $$tns estimate_slack_ps $$estimate critical_start $$start critical_end $$end \
	    critical_cells $$depth sta_ss_setup_ws_ps $$ss_setup sta_ss_setup_tns_ps $$ss_setup_tns \
	    sta_ff_hold_ws_ps $$ff_hold sta_ff_hold_tns_ps $$ff_hold_tns; } \
	  | tee $(SYNTH_DIR)/summary.txt
	@echo "synth: $(SYNTH_TOP) done ($(SYNTH_DIR))"

# Every unit is run even after a failure, and the target fails at the end.
synth-units:
	@mkdir -p build/synth
	@failed=0; \
	for pair in $(SYNTH_UNITS); do \
	  unit=$${pair%%:*}; \
	  printf '%s\n' "-F ../../rtl/pkg/yf_pkg.f" "-F ../../rtl/common/yf_common.f" \
	    "-F ../../$${pair#*:}" > build/synth/$$unit.f; \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit SYNTH_FILES=build/synth/$$unit.f \
	    || failed=$$((failed + 1)); \
	done; \
	echo "synth-units: $$failed of $(words $(SYNTH_UNITS)) failed"; \
	(( failed == 0 ))
