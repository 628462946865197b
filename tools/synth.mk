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
SYNTH_BUILD ?= build/synth
SYNTH_DIR    = $(SYNTH_BUILD)/$(SYNTH_TOP)

# The top has its own port budgets. A unit alone takes the unit constraints.
SYNTH_SDC ?= $(if $(filter yf_top,$(SYNTH_TOP)),syn/yf_top.sdc,syn/yf_unit.sdc)

# Clock of the requirements in the time unit of the libraries (ps). The run
# stops if the constraints give another period.
SYNTH_PERIOD := 1739

# The macro models are for simulation. Synthesis leaves their list out and
# takes the macros from Liberty.
SYNTH_SKIP ?= rtl/common/macros/yf_macros.f

# =============================================================================
# Run limits
# =============================================================================
SYNTH_THREADS ?= 4
SYNTH_PIN_TREES ?= 8
SYNTH_TIMEOUT ?= 2400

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

# The RAM macros have one Liberty file each, which serves both corners.
SYNTH_MACRO_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_MACROS := \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

SYNTH_MACRO_LIBS = $(patsubst %,$(SYNTH_MACRO_DIR)/%.lib,$(SYNTH_MACROS))

# Units synthesized apart stand in a run as cells of the timing models that
# their own runs wrote, one per corner (ss, ff). A run that no other run
# takes as a box need not write its models (SYNTH_MODEL=0).
SYNTH_BOXES ?=
SYNTH_MODEL ?= 1

# Units whose timing model cannot be written stand as black boxes without
# one. Synthesis budgets their pins, and OpenSTA leaves paths through them
# untimed (its warning 198).
SYNTH_BUDGET ?=

# Corners that synth-time times; a run that a lack of memory stopped at one
# corner can be finished at the other.
SYNTH_CORNERS ?= ss ff
SYNTH_BOX_LIBS = $(foreach box,$(SYNTH_BOXES),$(SYNTH_BUILD)/$(box)/$(box)_$(1).lib)

# OpenSTA reads plain Liberty only, so every file is unpacked once.
SYNTH_LIB_OUT := $(SYNTH_BUILD)/lib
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
  yf_regs:rtl/regs/yf_regs.f \
  yf_rxfrm:rtl/rx/yf_rxfrm.f \
  yf_egress:rtl/rx/yf_egress.f

# The decoder parts that the top takes as boxes, each built once from the
# whole list. The engines repeat 24 and 16 times and the window lane twice.
# The model of the lane (1.8 million cells) took OpenSTA over 9 GB and was
# stopped for lack of memory, so the lane stands as a black box.
SYNTH_PARTS        := yf_siso yf_bch_hd_word
SYNTH_BUDGET_PARTS := yf_brd_win_lane

# =============================================================================
# One run
# =============================================================================
.PHONY: synth synth-one synth-time synth-models synth-summary synth-total synth-units

# synth-time times a netlist again without building it anew.
synth-one: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS) $(SYNTH_LIBS_FF))
	@for tool in $(SYNTH_TOOL) sta timeout; do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; done
	@for file in $(SYNTH_FILES) $(SYNTH_SDC) tools/synth.tcl $(SYNTH_MACRO_LIBS) \
	             $(call SYNTH_BOX_LIBS,ss); do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP) from $(SYNTH_FILES) with $(SYNTH_SDC)$(if $(SYNTH_BOXES), and boxes $(SYNTH_BOXES))"

	@# Synthesis at the slow corner
	@status=0; \
	timeout $(SYNTH_TIMEOUT) $(SYNTH_TOOL) tools/synth.tcl top=$(SYNTH_TOP) \
	  files=$(SYNTH_FILES) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
	  period=$(SYNTH_PERIOD) reset=$(SYNTH_RESET) threads=$(SYNTH_THREADS) \
	  libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))" \
	  macros="$(SYNTH_MACRO_LIBS) $(call SYNTH_BOX_LIBS,ss)" skip="$(SYNTH_SKIP)" pin_trees=$(SYNTH_PIN_TREES) blackboxes="$(SYNTH_BUDGET)" \
	  > $(SYNTH_DIR)/synth.log 2>&1 || status=$$?; \
	if (( status == 124 )); then \
	  echo "synth: FAILED, stopped after $(SYNTH_TIMEOUT) s ($(SYNTH_DIR)/synth.log)"; exit 1; fi; \
	if (( status != 0 )) || grep -q '^ERROR' $(SYNTH_DIR)/synth.log; then \
	  tail -20 $(SYNTH_DIR)/synth.log; \
	  echo "synth: FAILED with exit status $$status ($(SYNTH_DIR)/synth.log)"; exit 1; fi
	@grep -E '^Warning' $(SYNTH_DIR)/synth.log || true
	@$(MAKE) --no-print-directory synth-time

synth-time: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS) $(SYNTH_LIBS_FF))
	@for file in $(SYNTH_DIR)/$(SYNTH_TOP).v $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/synth.log \
	             $(SYNTH_SDC) $(call SYNTH_BOX_LIBS,ss) $(call SYNTH_BOX_LIBS,ff); do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done

	@# Setup and hold at both corners on the netlist, and a timing model of
	@# the netlist at each corner for a run that takes it as a box
	@for corner in $(SYNTH_CORNERS); do \
	  status=0; \
	  if [[ $$corner == ss ]]; then libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS)) $(call SYNTH_BOX_LIBS,ss)"; \
	  else libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_FF)) $(call SYNTH_BOX_LIBS,ff)"; fi; \
	  { for lib in $$libs $(SYNTH_MACRO_LIBS); do echo "read_liberty $$lib"; done; \
	    echo "read_verilog $(SYNTH_DIR)/$(SYNTH_TOP).v"; \
	    echo "link_design $(SYNTH_TOP)"; \
	    echo "read_sdc $(SYNTH_SDC)"; \
	    echo "report_checks -path_delay max -group_path_count 5 -digits 1"; \
	    echo "report_checks -path_delay min -group_path_count 5 -digits 1"; \
	    echo "report_worst_slack -max -digits 1"; \
	    echo "report_tns -max -digits 1"; \
	    echo "report_worst_slack -min -digits 1"; \
	    echo "report_tns -min -digits 1"; \
	    if (( $(SYNTH_MODEL) )); then \
	      echo "write_timing_model -library_name $(SYNTH_TOP)_$$corner $(SYNTH_DIR)/$(SYNTH_TOP)_$$corner.lib"; fi; \
	    echo "exit"; } > $(SYNTH_DIR)/sta_$$corner.tcl; \
	  timeout $(SYNTH_TIMEOUT) sta -no_init -no_splash -exit $(SYNTH_DIR)/sta_$$corner.tcl \
	    > $(SYNTH_DIR)/sta_$$corner.rpt 2>&1 || status=$$?; \
	  if (( status != 0 )); then \
	    tail -20 $(SYNTH_DIR)/sta_$$corner.rpt; \
	    echo "synth: FAILED, timing at $$corner with exit status $$status"; exit 1; fi; \
	  if grep -E '^(Error|Warning)' $(SYNTH_DIR)/sta_$$corner.rpt | grep -v '^Warning 1212:' \
	     | grep -vE '^Warning 198: .* module ($(subst $(eval) ,|,$(strip $(SYNTH_BUDGET) -))) not found'; then \
	    echo "synth: FAILED, timing at $$corner ($(SYNTH_DIR)/sta_$$corner.rpt)"; exit 1; fi; \
	  if (( $(SYNTH_MODEL) )) && ! test -s $(SYNTH_DIR)/$(SYNTH_TOP)_$$corner.lib; then \
	    echo "synth: FAILED, no timing model at $$corner"; exit 1; fi; \
	done

	@if (( $(SYNTH_MODEL) )); then $(MAKE) --no-print-directory synth-models; fi
	@$(MAKE) --no-print-directory synth-summary

# The timing models lose their clock tree paths. The netlist of a unit has no
# clock tree, so the path is the delay of one unbuffered net (58 ns behind the
# clock gate of yf_siso), which OpenSTA and gatesyn would take as the clock
# latency of the box, while every run times ideal clocks.
synth-models:
	@for corner in ss ff; do \
	  model=$(SYNTH_DIR)/$(SYNTH_TOP)_$$corner.lib; \
	  test -s $$model || { echo "synth: missing $$model"; exit 1; }; \
	  awk 'depth == 0 && /^[[:space:]]*timing\(\)[[:space:]]*\{/ { block = $$0 "\n"; depth = 1; drop = 0; next } \
	       depth > 0 { block = block $$0 "\n"; if ($$0 ~ /clock_tree_path/) drop = 1; \
	                   line = $$0; depth += gsub(/\{/, "", line) - gsub(/\}/, "", line); \
	                   if (depth == 0 && !drop) printf "%s", block; next } \
	       { print }' $$model > $$model.part; \
	  ! grep -q clock_tree_path $$model.part || { echo "synth: FAILED, clock tree path left in $$model"; exit 1; }; \
	  grep -q 'setup_rising' $$model.part || { echo "synth: FAILED, no setup arcs left in $$model"; exit 1; }; \
	  mv $$model.part $$model; \
	done

# The summary alone, from the reports of a run
synth-summary:
	@# RAM macros in the netlist with their Liberty area, and boxes
	@: > $(SYNTH_DIR)/macros.rpt; : > $(SYNTH_DIR)/boxes.rpt; \
	for lib in $(SYNTH_MACRO_LIBS); do \
	  name=$$(basename $$lib .lib); \
	  count=$$(grep -cE "^[[:space:]]*$$name[[:space:]]" $(SYNTH_DIR)/$(SYNTH_TOP).v || true); \
	  (( count > 0 )) || continue; \
	  area=$$(awk '/^[[:space:]]*area[[:space:]]*:/ {gsub(/;/, "", $$3); print $$3; exit}' $$lib); \
	  [[ -n $$area ]] || { echo "synth: FAILED, no area in $$lib"; exit 1; }; \
	  printf '%-24s %8d %14.3f\n' $$name $$count $$(awk -v c=$$count -v a=$$area 'BEGIN {print c * a}') \
	    >> $(SYNTH_DIR)/macros.rpt; \
	done; \
	for box in $(SYNTH_BOXES); do \
	  count=$$(grep -cE "^[[:space:]]*$$box[[:space:]]" $(SYNTH_DIR)/$(SYNTH_TOP).v || true); \
	  (( count > 0 )) || { echo "synth: FAILED, box $$box is not in the netlist"; exit 1; }; \
	  lib=$(SYNTH_BUILD)/$$box/$${box}_ss.lib; \
	  area=$$(awk '/^[[:space:]]*area[[:space:]]*:/ {gsub(/;/, "", $$3); print $$3; exit}' $$lib); \
	  [[ -n $$area ]] || { echo "synth: FAILED, no area in $$lib"; exit 1; }; \
	  printf '%-24s %8d %14.3f\n' $$box $$count $$(awk -v c=$$count -v a=$$area 'BEGIN {print c * a}') \
	    >> $(SYNTH_DIR)/boxes.rpt; \
	done; \
	for box in $(SYNTH_BUDGET); do \
	  count=$$(grep -cE "^[[:space:]]*$$box[[:space:]]" $(SYNTH_DIR)/$(SYNTH_TOP).v || true); \
	  (( count > 0 )) || { echo "synth: FAILED, box $$box is not in the netlist"; exit 1; }; \
	  printf '%-24s %8d %14.3f\n' $$box $$count 0 >> $(SYNTH_DIR)/boxes.rpt; \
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
	macros=$$(awk '{n += $$2} END {print n + 0}' $(SYNTH_DIR)/macros.rpt); \
	macro_area=$$(awk '{a += $$3} END {printf "%.1f", a}' $(SYNTH_DIR)/macros.rpt); \
	boxes=$$(awk '{n += $$2} END {print n + 0}' $(SYNTH_DIR)/boxes.rpt); \
	box_area=$$(awk '{a += $$3} END {printf "%.1f", a}' $(SYNTH_DIR)/boxes.rpt); \
	[[ -n $$cells && -n $$area ]] && { \
	  cells=$$(( cells - macros - boxes )); \
	  area=$$(awk -v a=$$area -v m=$$macro_area -v b=$$box_area 'BEGIN {printf "%.1f", a - m - b}'); }; \
	for corner in ss ff; do \
	  rpt=$(SYNTH_DIR)/sta_$$corner.rpt; \
	  declare "setup_$$corner=$$(awk '$$1 == "worst" && $$3 == "max" {print $$4}' $$rpt)"; \
	  declare "setup_tns_$$corner=$$(awk '$$1 == "tns" && $$2 == "max" {print $$3}' $$rpt)"; \
	  declare "hold_$$corner=$$(awk '$$1 == "worst" && $$3 == "min" {print $$4}' $$rpt)"; \
	  declare "hold_tns_$$corner=$$(awk '$$1 == "tns" && $$2 == "min" {print $$3}' $$rpt)"; \
	done; \
	for value in "$$cells" "$$registers" "$$area" "$$wns" "$$tns" "$$estimate" "$$start" "$$end" \
	             "$$setup_ss" "$$setup_tns_ss" "$$hold_ss" "$$hold_tns_ss" \
	             "$$setup_ff" "$$setup_tns_ff" "$$hold_ff" "$$hold_tns_ff"; do \
	  [[ -n $$value && $$value != none ]] || { \
	    echo "synth: FAILED, a figure is missing from the reports of $(SYNTH_DIR)"; exit 1; }; \
	done; \
	(( depth > 0 )) || { echo "synth: FAILED, no critical path in $(SYNTH_DIR)/timing.rpt"; exit 1; }; \
	{ printf '%-22s %s\n' top $(SYNTH_TOP) cells $$cells registers $$registers logic_area_um2 $$area \
	    macros $$macros macro_area_um2 $$macro_area boxes $$boxes \
	    setup_wns_ps $$wns setup_tns_ps $$tns estimate_slack_ps $$estimate critical_start $$start critical_end $$end \
	    critical_cells $$depth \
	    sta_ss_setup_ws_ps $$setup_ss sta_ss_setup_tns_ps $$setup_tns_ss \
	    sta_ss_hold_ws_ps $$hold_ss sta_ss_hold_tns_ps $$hold_tns_ss \
	    sta_ff_setup_ws_ps $$setup_ff sta_ff_setup_tns_ps $$setup_tns_ff \
	    sta_ff_hold_ws_ps $$hold_ff sta_ff_hold_tns_ps $$hold_tns_ff; } \
	  | tee $(SYNTH_DIR)/summary.txt
	@echo "synth: $(SYNTH_TOP) done ($(SYNTH_DIR))"

# =============================================================================
# Whole design
# =============================================================================
# The decoder parts are built once each, and the top takes them as boxes
# with their timing models. The totals add each part once per instance.
synth:
	@for part in $(SYNTH_PARTS); do \
	  $(MAKE) --no-print-directory synth-one SYNTH_TOP=$$part SYNTH_FILES=$(FILELIST) \
	    SYNTH_SDC=syn/yf_unit.sdc || exit 1; \
	done
	@for part in $(SYNTH_BUDGET_PARTS); do \
	  $(MAKE) --no-print-directory synth-one SYNTH_TOP=$$part SYNTH_FILES=$(FILELIST) \
	    SYNTH_SDC=syn/yf_unit.sdc SYNTH_MODEL=0 || exit 1; \
	done
	@$(MAKE) --no-print-directory synth-one SYNTH_TOP=$(TOP) SYNTH_FILES=$(FILELIST) \
	  SYNTH_BOXES="$(SYNTH_PARTS)" SYNTH_BUDGET="$(SYNTH_BUDGET_PARTS)" SYNTH_MODEL=0
	@$(MAKE) --no-print-directory synth-total

# Totals of the top and its parts from the summaries of their runs
synth-total:
	@top=$(SYNTH_BUILD)/$(TOP); \
	figure() { awk -v key=$$2 '$$1 == key {print $$2}' $$1/summary.txt; }; \
	cells=$$(figure $$top cells); registers=$$(figure $$top registers); area=$$(figure $$top logic_area_um2); \
	macros=$$(figure $$top macros); macro_area=$$(figure $$top macro_area_um2); \
	setup=$$(figure $$top sta_ss_setup_ws_ps); hold=$$(figure $$top sta_ff_hold_ws_ps); \
	for part in $(SYNTH_PARTS) $(SYNTH_BUDGET_PARTS); do \
	  count=$$(awk -v name=$$part '$$1 == name {print $$2}' $$top/boxes.rpt); \
	  dir=$(SYNTH_BUILD)/$$part; \
	  for value in "$$count" "$$(figure $$dir cells)" "$$(figure $$dir registers)" "$$(figure $$dir logic_area_um2)" \
	               "$$(figure $$dir macros)" "$$(figure $$dir macro_area_um2)" \
	               "$$(figure $$dir sta_ss_setup_ws_ps)" "$$(figure $$dir sta_ff_hold_ws_ps)"; do \
	    [[ -n $$value ]] || { echo "synth: FAILED, a figure of $$part is missing"; exit 1; }; \
	  done; \
	  cells=$$(( cells + count * $$(figure $$dir cells) )); \
	  registers=$$(( registers + count * $$(figure $$dir registers) )); \
	  macros=$$(( macros + count * $$(figure $$dir macros) )); \
	  area=$$(awk -v a=$$area -v n=$$count -v b=$$(figure $$dir logic_area_um2) 'BEGIN {printf "%.1f", a + n * b}'); \
	  macro_area=$$(awk -v a=$$macro_area -v n=$$count -v b=$$(figure $$dir macro_area_um2) \
	    'BEGIN {printf "%.1f", a + n * b}'); \
	  setup=$$(awk -v a=$$setup -v b=$$(figure $$dir sta_ss_setup_ws_ps) 'BEGIN {print (b < a) ? b : a}'); \
	  hold=$$(awk -v a=$$hold -v b=$$(figure $$dir sta_ff_hold_ws_ps) 'BEGIN {print (b < a) ? b : a}'); \
	done; \
	{ printf '%-22s %s\n' top $(TOP) parts "$(SYNTH_PARTS) $(SYNTH_BUDGET_PARTS)" cells $$cells registers $$registers \
	    logic_area_um2 $$area macros $$macros macro_area_um2 $$macro_area \
	    sta_ss_setup_ws_ps $$setup sta_ff_hold_ws_ps $$hold; } | tee $$top/total.txt
	@echo "synth: $(TOP) and its parts done ($(SYNTH_BUILD))"

# Every unit is run even after a failure, and the target fails at the end.
synth-units:
	@mkdir -p $(SYNTH_BUILD)
	@failed=0; \
	for pair in $(SYNTH_UNITS); do \
	  unit=$${pair%%:*}; \
	  printf '%s\n' "-F $(CURDIR)/rtl/pkg/yf_pkg.f" "-F $(CURDIR)/rtl/common/yf_common.f" \
	    "-F $(CURDIR)/$${pair#*:}" > $(SYNTH_BUILD)/$$unit.f; \
	  $(MAKE) --no-print-directory synth-one SYNTH_TOP=$$unit SYNTH_FILES=$(SYNTH_BUILD)/$$unit.f \
	    || failed=$$((failed + 1)); \
	done; \
	echo "synth-units: $$failed of $(words $(SYNTH_UNITS)) failed"; \
	(( failed == 0 ))
