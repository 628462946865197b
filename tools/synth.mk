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
SYNTH_DIR   ?= $(SYNTH_BUILD)/$(SYNTH_TOP)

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
SYNTH_THREADS ?= 2
SYNTH_PIN_TREES ?= 8

# The output FIFO of yf_egress holds one register copy of its enables and
# addresses per macro column, which synthesis would otherwise join.
SYNTH_KEEP_REGISTERS ?= $(if $(filter yf_egress yf_top,$(SYNTH_TOP)),1,0)

SYNTH_TIMEOUT ?= 2400

# With SYNTH_TIME=0 a run stops after synthesis, and make synth-time times
# its netlist later. Timing takes a fraction of the memory of synthesis.
SYNTH_TIME ?= 1

# Every run writes its inner stages for the equivalence check (SYNTH_STAGES=0
# leaves them out). The top run of make synth leaves them out, because they
# took it from 5.0 to 7.3 GB and the top has no equivalence run.
SYNTH_STAGES     ?= 1
SYNTH_STAGES_TOP ?= 0

# Every synthesis and timing process runs with its address space capped at
# 12 GiB, so that a run that grows too far fails on its own rather than
# starving the other jobs of the machine.
SYNTH_MEMORY ?= 12884901888
SYNTH_LIMIT   = prlimit --as=$(SYNTH_MEMORY) timeout $(SYNTH_TIMEOUT)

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

# The figures of a run add those of each model cell once per instance, and
# the run fails if a box of SYNTH_BOXES is in neither the netlist nor a kept
# module. A kept module timed alone may hold none (SYNTH_BOX_CHECK=0).
SYNTH_BOX_CHECK ?= 1

# Units whose timing model cannot be written stand as black boxes without
# one (SYNTH_BUDGET). OpenSTA's timing model takes one timing of the whole
# netlist per input pin, which a unit with thousands of input bits and
# hundreds of thousands of cells does not finish in hours. Such a box is
# timed as a cell of its port times, written from the port declarations of
# its netlist. Every run writes the times of its own ports at each corner
# (ports_<corner>.txt): the latest and earliest arrival of each output, and
# the setup and hold required time of each input. A stub pin takes these, so
# that a path between the parent and the box, and a wire between two boxes,
# is checked against the real delay inside the box. A box without port
# times keeps the budgets of syn/yf_unit.sdc instead, which leave 0.4 of the
# period outside an input and 0.6 outside an output, so the box takes the
# rest. Such an input has a setup time of 0.6 of the period and a hold time
# of 0, and such an output is valid 0.4 of the period after the clock, or at
# once for hold. With SYNTH_STUB_TIMES=0 every pin keeps the budget.
SYNTH_BUDGET ?=
SYNTH_BUDGET_INPUT_SHARE  := 0.4
SYNTH_BUDGET_OUTPUT_SHARE := 0.6
SYNTH_STUB_TIMES ?= 1

# Boxes of SYNTH_BUDGET that keep the budget on every pin, for a run made
# before their own runs have written their port times. The summary names
# them, and make synth-total refuses a top with any.
SYNTH_BUDGET_BOXES ?=

# The top is no box of another run and writes no port times (SYNTH_PORTS=0).
SYNTH_PORTS ?= $(if $(filter $(TOP),$(SYNTH_TOP)),0,1)

# A run with boxes writes the worst path between every pair of its boxes,
# ports and own logic, setup at the slow corner and hold at the fast one
# (pairs_<corner>.txt).
SYNTH_PAIRS ?= $(if $(strip $(SYNTH_KEEP)$(SYNTH_BUDGET)),1,0)

# Each input pin of a stub loads its driver with about one register data pin
# (fF), because the logic behind it is not seen. Each output has the slew of
# a register output with a light load (ps).
SYNTH_BUDGET_LOAD := 0.5
SYNTH_BUDGET_SLEW := 20

# Modules kept whole in a run (SYNTH_KEEP) are built once each, whatever
# their number of instances. synth-time times each of them alone from the
# netlist of the run, with the unit constraints, into parts/<module>/. The
# run itself is then timed on its shell, the netlist without the bodies of
# the kept modules, which stand there as budgeted boxes.
SYNTH_KEEP ?=

# With SYNTH_KEPT_TIMING=0, synth-time times the shell again without timing
# the kept modules anew.
SYNTH_KEPT_TIMING ?= 1

# The netlist that synth-time times, and whether the run has reports of
# synthesis (a kept module has the reports of its parent only).
SYNTH_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
SYNTH_GATES   ?= 1

# Corners that synth-time times; a run that a lack of memory stopped at one
# corner can be finished at the other. The corners run at once, one process
# each, unless SYNTH_CORNERS_AT_ONCE=0.
SYNTH_CORNERS ?= ss ff
SYNTH_CORNERS_AT_ONCE ?= 1
SYNTH_BOX_LIBS = $(foreach box,$(SYNTH_BOXES),$(SYNTH_BUILD)/$(box)/$(box)_$(1).lib)

# OpenSTA reads plain Liberty only, so every file is unpacked once.
SYNTH_LIB_OUT := $(SYNTH_BUILD)/lib
SYNTH_PLAIN   = $(addprefix $(SYNTH_LIB_OUT)/,$(patsubst %.gz,%,$(1)))

# Two makes can unpack the same file at once, so each writes its own part
# file and renames it into place, which is atomic.
$(SYNTH_LIB_OUT)/%.lib:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_LIB_OUT)
	@part=$@.part.$$$$; \
	if test -f $(SYNTH_LIB_DIR)/$*.lib.gz; then \
	  gzip -dc $(SYNTH_LIB_DIR)/$*.lib.gz > $$part; \
	elif test -f $(SYNTH_LIB_DIR)/$*.lib; then \
	  cp $(SYNTH_LIB_DIR)/$*.lib $$part; \
	else \
	  echo "synth: missing library $(SYNTH_LIB_DIR)/$*.lib(.gz)"; exit 1; \
	fi && mv -f $$part $@ || { rm -f $$part; exit 1; }

# The netlist timed by OpenSTA: the shell of a run with kept modules.
SYNTH_TIMED = $(if $(strip $(SYNTH_KEEP)),$(SYNTH_DIR)/modules/$(SYNTH_TOP).v,$(SYNTH_NETLIST))

# =============================================================================
# Units
# =============================================================================
# Each unit alone reads the package and the common cells ahead of its own
# list, which holds only its sources. A unit that needs other lists names
# them ahead of its own, separated by commas. SYNTH_SOURCE names the folder
# that holds rtl/, such as an export of one commit.
SYNTH_SOURCE ?= $(CURDIR)
SYNTH_UNITS := \
  yf_txfrm:rtl/tx/yf_txfrm.f \
  yf_brd_enc:rtl/tx/yf_brd_enc.f \
  yf_stc_enc:rtl/tx/yf_stc_enc.f \
  yf_ingress:rtl/tx/yf_ingress.f \
  yf_regs:rtl/regs/yf_regs.f \
  yf_rxfrm:rtl/rx/yf_rxfrm.f \
  yf_egress:rtl/rx/yf_egress.f

# The staircase receive units run alone from their own lists. They are parts
# of make synth as well and share their folders, so the later run counts.
SYNTH_STC_UNITS := \
  yf_ham_sd:rtl/dec/yf_ham_sd.f \
  yf_bch_hd_stc:rtl/dec/yf_gf.f,rtl/dec/yf_bch_hd_stc.f \
  yf_stc_win:rtl/dec/yf_gf.f,rtl/dec/yf_bch_hd_stc.f,rtl/dec/yf_stc_win.f

# The decoder parts, each built once from the whole list. The engines stand
# as cells of their timing models, the braided engines (24 and 16) in the
# top and the staircase word decoders (16) in the staircase window. The
# braided window lane (2), the staircase window and the inner decoder stand
# in the top as budgeted boxes. The lane and the window keep their stages
# whole, so that each distinct stage is built and timed once and the part is
# timed on its shell. A part that holds boxes of its own names them in
# SYNTH_BOXES_<part>, and its figures count them.
SYNTH_PARTS        := yf_siso yf_bch_hd_word yf_bch_hd_stc
SYNTH_BUDGET_PARTS := yf_brd_win_lane yf_stc_win yf_ham_sd yf_brd_win_timing yf_brd_win_rings \
                      yf_brd_win_egress_row yf_brd_win_arrival yf_brd_win_final
SYNTH_KEEP_yf_brd_win_lane := yf_brd_win_soft yf_brd_win_stage4 yf_brd_win_hard
SYNTH_KEEP_yf_stc_win      := yf_stc_win_arrival yf_stc_win_timing yf_stc_win_banks yf_stc_win_decode \
                              yf_stc_win_final
SYNTH_BOXES_yf_stc_win     := yf_bch_hd_stc
SYNTH_TOP_BOXES = $(filter-out $(foreach part,$(SYNTH_BUDGET_PARTS),$(SYNTH_BOXES_$(part))),$(SYNTH_PARTS))

# The top takes every unit and decoder part as a box of its port times, so
# that its own run holds only the wiring of the decoders and the idle gates.
SYNTH_TOP_BUDGET = $(SYNTH_BUDGET_PARTS) $(foreach pair,$(SYNTH_UNITS),$(firstword $(subst :, ,$(pair))))

# =============================================================================
# One run
# =============================================================================
.PHONY: synth synth-top synth-one synth-time synth-kept synth-models synth-summary synth-total synth-units \
        synth-stc-units synth-table

# synth-time times a netlist again without building it anew.
synth-one: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS) $(SYNTH_LIBS_FF))
	@for tool in $(SYNTH_TOOL) sta timeout prlimit; do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; done
	@for file in $(SYNTH_FILES) $(SYNTH_SDC) tools/synth.tcl $(SYNTH_MACRO_LIBS) \
	             $(call SYNTH_BOX_LIBS,ss); do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP) from $(SYNTH_FILES) with $(SYNTH_SDC)$(if $(SYNTH_BOXES), and boxes $(SYNTH_BOXES))$(if $(SYNTH_KEEP), keeping $(SYNTH_KEEP))"

	@# Synthesis at the slow corner
	@status=0; \
	$(SYNTH_LIMIT) $(SYNTH_TOOL) tools/synth.tcl top=$(SYNTH_TOP) \
	  files=$(SYNTH_FILES) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
	  period=$(SYNTH_PERIOD) reset=$(SYNTH_RESET) threads=$(SYNTH_THREADS) \
	  libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))" \
	  macros="$(SYNTH_MACRO_LIBS) $(call SYNTH_BOX_LIBS,ss)" skip="$(SYNTH_SKIP)" pin_trees=$(SYNTH_PIN_TREES) \
	  keep_registers=$(SYNTH_KEEP_REGISTERS) \
	  blackboxes="$(SYNTH_BUDGET)" keep="$(SYNTH_KEEP)" \
	  $(if $(filter 1,$(SYNTH_STAGES)),stages=$(SYNTH_DIR)/stages) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || status=$$?; \
	if (( status == 124 )); then \
	  echo "synth: FAILED, stopped after $(SYNTH_TIMEOUT) s ($(SYNTH_DIR)/synth.log)"; exit 1; fi; \
	if (( status != 0 )) || grep -q '^ERROR' $(SYNTH_DIR)/synth.log; then \
	  tail -20 $(SYNTH_DIR)/synth.log; \
	  echo "synth: FAILED with exit status $$status ($(SYNTH_DIR)/synth.log)"; exit 1; fi
	@grep -E '^Warning' $(SYNTH_DIR)/synth.log || true
	@if (( $(SYNTH_TIME) )); then $(MAKE) --no-print-directory synth-time; fi

synth-time: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS) $(SYNTH_LIBS_FF))
	@for file in $(SYNTH_NETLIST) $(SYNTH_SDC) tools/sta_figures.tcl tools/sta_ports.tcl tools/synth_stub.awk \
	             $(call SYNTH_BOX_LIBS,ss) $(call SYNTH_BOX_LIBS,ff) \
	             $(if $(filter 1,$(SYNTH_GATES)),$(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/synth.log); do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done
	@mkdir -p $(SYNTH_DIR)
	@if [[ -n "$(strip $(SYNTH_KEEP))" ]] && (( $(SYNTH_KEPT_TIMING) )); then \
	  $(MAKE) --no-print-directory synth-kept; fi
	@if [[ -n "$(strip $(SYNTH_KEEP))" ]]; then \
	  test -s $(SYNTH_TIMED) || { echo "synth: missing $(SYNTH_TIMED)"; exit 1; }; fi

	@# Stubs of the budgeted boxes, from the port declarations of their
	@# netlists: the kept modules of this run and the units of SYNTH_BUDGET
	@rm -rf $(SYNTH_DIR)/stubs; mkdir -p $(SYNTH_DIR)/stubs; \
	sources=""; \
	if [[ -n "$(strip $(SYNTH_KEEP))" ]]; then \
	  for file in $(SYNTH_DIR)/modules/*.v; do \
	    [[ $$(basename $$file .v) == $(SYNTH_TOP) ]] || sources="$$sources $$(basename $$file .v):$$file"; done; fi; \
	for box in $(SYNTH_BUDGET); do \
	  file=$(SYNTH_BUILD)/$$box/modules/$$box.v; test -f $$file || file=$(SYNTH_BUILD)/$$box/$$box.v; \
	  test -f $$file || { echo "synth: missing the netlist of $$box ($$file)"; exit 1; }; \
	  sources="$$sources $$box:$$file"; done; \
	for pair in $$sources; do \
	  module=$${pair%%:*}; stub=$(SYNTH_DIR)/stubs/$$module; \
	  times=$(SYNTH_DIR)/parts/$$module; [[ -d $$times ]] || times=$(SYNTH_BUILD)/$$module; \
	  awk -v name=$$module '$$1 == "module" { n = $$2; sub(/\(.*$$/, "", n); inside = (n == name); header = inside } \
	       inside && header { print; if ($$0 ~ /\);[[:space:]]*$$/) header = 0; next } \
	       inside && $$1 ~ /^(input|output|inout)$$/ { print } \
	       inside && $$1 == "endmodule" { print; inside = 0 }' $${pair#*:} > $$stub.v; \
	  grep -qE '^[[:space:]]*(input|output)' $$stub.v || { echo "synth: FAILED, no ports of $$module in $${pair#*:}"; exit 1; }; \
	  for corner in $(SYNTH_CORNERS); do \
	    file=""; \
	    if (( $(SYNTH_STUB_TIMES) )) && [[ " $(SYNTH_BUDGET_BOXES) " != *" $$module "* ]]; then \
	      file=$$times/ports_$$corner.txt; \
	      test -s $$file || { echo "synth: FAILED, no port times of $$module ($$file)"; exit 1; }; fi; \
	    for bound in max min; do \
	      awk -v cell=$$module -v library=$${module}_$${corner}_$$bound -v clock=i_clk -v bound=$$bound \
	        -v period=$(SYNTH_PERIOD) -v input_share=$(SYNTH_BUDGET_INPUT_SHARE) -v output_share=$(SYNTH_BUDGET_OUTPUT_SHARE) -v load=$(SYNTH_BUDGET_LOAD) \
	        -v slew=$(SYNTH_BUDGET_SLEW) -v times=$$file -f tools/synth_stub.awk $$stub.v \
	        > $$stub.$$corner.$$bound.lib 2>> $(SYNTH_DIR)/stubs/pins_$$corner.rpt; \
	      grep -q "cell ($$module)" $$stub.$$corner.$$bound.lib || { echo "synth: FAILED, no stub of $$module"; exit 1; }; \
	    done; \
	    grep -q 'clock : true' $$stub.$$corner.max.lib || { echo "synth: FAILED, no clock pin i_clk on $$module"; exit 1; }; \
	  done; \
	done

	@# OpenSTA refuses the parameters that synthesis writes on a black box
	@# instance (yf_rxfrm in the top), which a stub does not take, so the
	@# netlist is timed from a copy without them.
	@# Setup and hold at both corners at once on the netlist, its figures at the
	@# slow corner (they are the same at both), a timing model of the
	@# netlist at each corner for a run that takes it as a box, and the
	@# times of its ports for a run that takes it as a budgeted box
	@timed=""; \
	for file in $(SYNTH_TIMED); do \
	  if grep -qE '^[[:space:]]*[A-Za-z_][A-Za-z0-9_]* #\(' $$file; then \
	    copy=$(SYNTH_DIR)/timed_$$(basename $$file); \
	    sed -E 's/^([[:space:]]*[A-Za-z_][A-Za-z0-9_]*) #\(.*\) ([^ ]+ \()$$/\1 \2/' $$file > $$copy; \
	    timed="$$timed $$copy"; \
	  else timed="$$timed $$file"; fi; \
	done; \
	for corner in $(SYNTH_CORNERS); do \
	  if [[ $$corner == ss ]]; then libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS)) $(call SYNTH_BOX_LIBS,ss)"; \
	  else libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_FF)) $(call SYNTH_BOX_LIBS,ff)"; fi; \
	  stubs=$$(ls $(SYNTH_DIR)/stubs/*.$$corner.max.lib 2>/dev/null || true); \
	  { for lib in $$libs $(SYNTH_MACRO_LIBS); do echo "read_liberty $$lib"; done; \
	    for stub in $$stubs; do echo "read_liberty -max $$stub"; echo "read_liberty -min $${stub%.max.lib}.min.lib"; done; \
	    for file in $$timed; do echo "read_verilog $$file"; done; \
	    echo "link_design $(SYNTH_TOP)"; \
	    echo "read_sdc $(SYNTH_SDC)"; \
	    echo "report_checks -path_delay max -group_path_count 5 -digits 1"; \
	    echo "report_checks -path_delay min -group_path_count 5 -digits 1"; \
	    echo "report_worst_slack -max -digits 1"; \
	    echo "report_tns -max -digits 1"; \
	    echo "report_worst_slack -min -digits 1"; \
	    echo "report_tns -min -digits 1"; \
	    if [[ $$corner == ss ]]; then \
	      echo "set macro_cells {$(SYNTH_MACROS)}"; \
	      echo "source tools/sta_figures.tcl"; fi; \
	    if (( $(SYNTH_PAIRS) )); then \
	      echo "set macro_cells {$(SYNTH_MACROS)}"; \
	      echo "set pairs_file $(SYNTH_DIR)/pairs_$$corner.txt"; \
	      echo "set pairs_bound $$([[ $$corner == ss ]] && echo max || echo min)"; \
	      echo "source tools/sta_pairs.tcl"; fi; \
	    if (( $(SYNTH_MODEL) )); then \
	      echo "write_timing_model -library_name $(SYNTH_TOP)_$$corner $(SYNTH_DIR)/$(SYNTH_TOP)_$$corner.lib"; fi; \
	    if (( $(SYNTH_PORTS) )); then \
	      echo "set ports_file $(SYNTH_DIR)/ports_$$corner.txt"; \
	      echo "source tools/sta_ports.tcl"; fi; \
	    echo "exit"; } > $(SYNTH_DIR)/sta_$$corner.tcl; \
	  rm -f $(SYNTH_DIR)/ports_$$corner.txt; \
	  $(SYNTH_LIMIT) sta -no_init -no_splash -exit $(SYNTH_DIR)/sta_$$corner.tcl \
	    > $(SYNTH_DIR)/sta_$$corner.rpt 2>&1 & \
	  declare "process_$$corner=$$!"; \
	  if (( ! $(SYNTH_CORNERS_AT_ONCE) )); then \
	    status=0; wait $$! || status=$$?; declare "status_$$corner=$$status"; declare "process_$$corner="; fi; \
	done; \
	for corner in $(SYNTH_CORNERS); do \
	  process=process_$$corner; [[ -n $${!process} ]] || continue; \
	  status=0; wait $${!process} || status=$$?; declare "status_$$corner=$$status"; \
	done; \
	for corner in $(SYNTH_CORNERS); do \
	  status=status_$$corner; status=$${!status}; \
	  if (( status != 0 )); then \
	    tail -20 $(SYNTH_DIR)/sta_$$corner.rpt; \
	    echo "synth: FAILED, timing of $(SYNTH_TOP) at $$corner with exit status $$status"; exit 1; fi; \
	  if grep -E '^(Error|Warning)' $(SYNTH_DIR)/sta_$$corner.rpt | grep -v '^Warning 1212:'; then \
	    echo "synth: FAILED, timing of $(SYNTH_TOP) at $$corner ($(SYNTH_DIR)/sta_$$corner.rpt)"; exit 1; fi; \
	  if (( $(SYNTH_MODEL) )) && ! test -s $(SYNTH_DIR)/$(SYNTH_TOP)_$$corner.lib; then \
	    echo "synth: FAILED, no timing model of $(SYNTH_TOP) at $$corner"; exit 1; fi; \
	  if (( $(SYNTH_PORTS) )) && ! test -s $(SYNTH_DIR)/ports_$$corner.txt; then \
	    echo "synth: FAILED, no port times of $(SYNTH_TOP) at $$corner"; exit 1; fi; \
	  if (( $(SYNTH_PAIRS) )) && ! grep -q '^pairs [0-9]' $(SYNTH_DIR)/sta_$$corner.rpt; then \
	    echo "synth: FAILED, no table of box pairs of $(SYNTH_TOP) at $$corner"; exit 1; fi; \
	done

	@if (( $(SYNTH_MODEL) )); then $(MAKE) --no-print-directory synth-models; fi
	@$(MAKE) --no-print-directory synth-summary

# Each kept module is timed alone, and the run then on its shell, the top
# module without the bodies of the kept ones. The netlist is split into one
# file per module first, so that each timing reads only the modules that it
# links rather than the whole netlist.
synth-kept:
	@netlist=$(SYNTH_NETLIST); folder=$(SYNTH_DIR)/modules; \
	rm -rf $$folder $(SYNTH_DIR)/parts; mkdir -p $$folder; \
	awk -v folder=$$folder '$$1 == "module" { name = $$2; sub(/\(.*$$/, "", name); file = folder "/" name ".v" } \
	     file != "" { print > file } $$1 == "endmodule" { close(file); file = "" }' $$netlist; \
	test -s $$folder/$(SYNTH_TOP).v || { echo "synth: FAILED, no module $(SYNTH_TOP) in $$netlist"; exit 1; }; \
	modules=$$(ls $$folder | sed 's/\.v$$//' | grep -vx '$(SYNTH_TOP)' || true); \
	[[ -n $$modules ]] || { echo "synth: FAILED, no kept module in $$netlist"; exit 1; }; \
	for module in $$modules; do \
	  [[ $$module =~ ^[A-Za-z_][A-Za-z0-9_]*$$ ]] || { \
	    echo "synth: FAILED, kept module name $$module cannot be timed alone"; exit 1; }; \
	  kept=0; for pattern in $(SYNTH_KEEP); do [[ $$module == $$pattern || $$module == $${pattern}__* ]] && kept=1; done; \
	  (( kept )) || { echo "synth: FAILED, module $$module of $$netlist is not kept"; exit 1; }; \
	done; \
	for module in $$modules; do \
	  files=$$folder/$$module.v; grown=1; \
	  while (( grown )); do grown=0; \
	    for other in $$modules; do \
	      [[ " $$files " == *" $$folder/$$other.v "* ]] && continue; \
	      if grep -qE "^[[:space:]]*$$other[[:space:]]" $$files; then files="$$files $$folder/$$other.v"; grown=1; fi; \
	    done; \
	  done; \
	  $(MAKE) --no-print-directory synth-time SYNTH_TOP=$$module SYNTH_DIR=$(SYNTH_DIR)/parts/$$module \
	    SYNTH_NETLIST="$$files" SYNTH_SDC=syn/yf_unit.sdc SYNTH_KEEP= SYNTH_BOXES="$(SYNTH_BOXES)" SYNTH_BUDGET= \
	    SYNTH_GATES=0 SYNTH_MODEL=0 SYNTH_CORNERS="ss ff" SYNTH_BOX_CHECK=0 || exit 1; \
	done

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

# Worst slacks of a summary, setup and hold at both corners. The worst slacks
# count every path of a run and of its kept modules and model cells, with the
# budgets of the unit constraints at their ports. The design slacks count the
# paths that no parent sees: from register to register in a run that writes
# port times (sta_ports.tcl), and every path of the top, whose boxes carry
# their port times.
SYNTH_WORST  := worst_ss_setup_ws_ps worst_ff_setup_ws_ps worst_ss_hold_ws_ps worst_ff_hold_ws_ps
SYNTH_DESIGN := design_ss_setup_ws_ps design_ff_setup_ws_ps design_ss_hold_ws_ps design_ff_hold_ws_ps

# The summary alone, from the reports of a run. Cells, registers, area and
# macros are counted by OpenSTA on the timed netlist, and a run with kept
# modules adds each of them once per instance in its shell.
synth-summary:
	@figure() { awk -v key=$$2 '$$1 == key {print $$2; exit}' $$1; }; \
	rpt=$(SYNTH_DIR)/sta_ss.rpt; \
	for key in cells registers logic_area macros macro_area boxes; do \
	  value=$$(awk -v key=$$key '$$1 == "figure" && $$2 == key {print $$3}' $$rpt); \
	  [[ -n $$value ]] || { echo "synth: FAILED, figure $$key missing from $$rpt"; exit 1; }; \
	  declare "own_$$key=$$value"; \
	done; \
	for corner in ss ff; do \
	  rpt=$(SYNTH_DIR)/sta_$$corner.rpt; \
	  declare "setup_$$corner=$$(awk '$$1 == "worst" && $$3 == "max" {print $$4}' $$rpt)"; \
	  declare "setup_tns_$$corner=$$(awk '$$1 == "tns" && $$2 == "max" {print $$3}' $$rpt)"; \
	  declare "hold_$$corner=$$(awk '$$1 == "worst" && $$3 == "min" {print $$4}' $$rpt)"; \
	  declare "hold_tns_$$corner=$$(awk '$$1 == "tns" && $$2 == "min" {print $$3}' $$rpt)"; \
	  declare "inner_setup_$$corner=$$(awk '$$1 == "inner" && $$4 == "max" {print $$5}' $$rpt)"; \
	  declare "inner_hold_$$corner=$$(awk '$$1 == "inner" && $$4 == "min" {print $$5}' $$rpt)"; \
	done; \
	if (( $(SYNTH_PORTS) )); then \
	  for value in "$$inner_setup_ss" "$$inner_hold_ss" "$$inner_setup_ff" "$$inner_hold_ff"; do \
	    [[ -n $$value ]] || { echo "synth: FAILED, an inner slack is missing from the reports of $(SYNTH_DIR)"; exit 1; }; \
	  done; \
	  design_ss_setup=$$inner_setup_ss; design_ff_setup=$$inner_setup_ff; \
	  design_ss_hold=$$inner_hold_ss; design_ff_hold=$$inner_hold_ff; \
	else \
	  design_ss_setup=$$setup_ss; design_ff_setup=$$setup_ff; design_ss_hold=$$hold_ss; design_ff_hold=$$hold_ff; \
	fi; \
	lower() { awk -v a=$$1 -v b=$$2 'BEGIN {print (b < a) ? b : a}'; }; \
	sta_start=$$(awk '/^Startpoint/ {print $$2; exit}' $(SYNTH_DIR)/sta_ss.rpt); \
	sta_end=$$(awk '/^Endpoint/ {print $$2; exit}' $(SYNTH_DIR)/sta_ss.rpt); \
	sta_depth=$$(awk '/^Endpoint/ {n++} n == 1 && /^ *-?[0-9.]+ +-?[0-9.]+ [v^] .*\(/ && !/\/(CLK|clk) / && !/\(in\)/ {c++} \
	  n == 1 && /data arrival time/ {print c - 1; exit}' $(SYNTH_DIR)/sta_ss.rpt); \
	for value in "$$setup_ss" "$$setup_tns_ss" "$$hold_ss" "$$hold_tns_ss" \
	             "$$setup_ff" "$$setup_tns_ff" "$$hold_ff" "$$hold_tns_ff" "$$sta_start" "$$sta_end" "$$sta_depth"; do \
	  [[ -n $$value && $$value != none ]] || { \
	    echo "synth: FAILED, a timing figure is missing from the reports of $(SYNTH_DIR)"; exit 1; }; \
	done; \
	cells=$$own_cells; registers=$$own_registers; area=$$own_logic_area; \
	macros=$$own_macros; macro_area=$$own_macro_area; \
	worst_ss_setup=$$setup_ss; worst_ff_setup=$$setup_ff; worst_ss_hold=$$hold_ss; worst_ff_hold=$$hold_ff; \
	kept=""; \
	if [[ -n "$(strip $(SYNTH_KEEP))" ]]; then \
	  for part in $(SYNTH_DIR)/parts/*/; do \
	    name=$$(basename $$part); \
	    count=$$(grep -cE "^[[:space:]]*$$name[[:space:]]" $(SYNTH_TIMED) || true); \
	    (( count > 0 )) || continue; \
	    kept="$$kept $$name:$$count"; \
	    for key in cells registers logic_area_um2 macros macro_area_um2 $(SYNTH_WORST) $(SYNTH_DESIGN); do \
	      [[ -n $$(figure $$part/summary.txt $$key) ]] || { echo "synth: FAILED, $$key of $$name is missing"; exit 1; }; \
	    done; \
	    for check in ss_setup ff_setup ss_hold ff_hold; do \
	      own=design_$$check; \
	      declare "design_$$check=$$(lower $${!own} $$(figure $$part/summary.txt design_$${check}_ws_ps))"; \
	    done; \
	    cells=$$(( cells + count * $$(figure $$part/summary.txt cells) )); \
	    registers=$$(( registers + count * $$(figure $$part/summary.txt registers) )); \
	    macros=$$(( macros + count * $$(figure $$part/summary.txt macros) )); \
	    area=$$(awk -v a=$$area -v n=$$count -v b=$$(figure $$part/summary.txt logic_area_um2) 'BEGIN {printf "%.1f", a + n * b}'); \
	    macro_area=$$(awk -v a=$$macro_area -v n=$$count -v b=$$(figure $$part/summary.txt macro_area_um2) \
	      'BEGIN {printf "%.1f", a + n * b}'); \
	    for check in ss_setup ff_setup ss_hold ff_hold; do \
	      own=worst_$$check; \
	      declare "worst_$$check=$$(awk -v a=$${!own} -v b=$$(figure $$part/summary.txt worst_$${check}_ws_ps) \
	        'BEGIN {print (b < a) ? b : a}')"; \
	    done; \
	  done; \
	  [[ -n $$kept ]] || { echo "synth: FAILED, no kept module in $(SYNTH_TIMED)"; exit 1; }; \
	fi; \
	instances() { awk -v name=$$1 '$$1 == "figure" && $$2 == "box" && $$3 == name {print $$4}' $(SYNTH_DIR)/sta_ss.rpt; }; \
	models=""; \
	for box in $(SYNTH_BOXES); do \
	  count=$$(instances $$box); count=$${count:-0}; total=$$count; \
	  for pair in $$kept; do \
	    inner=$$(figure $(SYNTH_DIR)/parts/$${pair%%:*}/summary.txt model_$$box); \
	    total=$$(( total + $${pair##*:} * $${inner:-0} )); \
	  done; \
	  (( total > 0 || ! $(SYNTH_BOX_CHECK) )) || { echo "synth: FAILED, box $$box is not in the netlist"; exit 1; }; \
	  models="$$models model_$$box $$total"; \
	  (( count > 0 )) || continue; \
	  dir=$(SYNTH_BUILD)/$$box; \
	  test -f $$dir/summary.txt || { echo "synth: missing $$dir/summary.txt"; exit 1; }; \
	  for key in cells registers logic_area_um2 macros macro_area_um2 $(SYNTH_WORST) $(SYNTH_DESIGN); do \
	    [[ -n $$(figure $$dir/summary.txt $$key) ]] || { echo "synth: FAILED, $$key of $$box is missing"; exit 1; }; \
	  done; \
	  for check in ss_setup ff_setup ss_hold ff_hold; do \
	    own=design_$$check; \
	    declare "design_$$check=$$(lower $${!own} $$(figure $$dir/summary.txt design_$${check}_ws_ps))"; \
	  done; \
	  cells=$$(( cells + count * $$(figure $$dir/summary.txt cells) )); \
	  registers=$$(( registers + count * $$(figure $$dir/summary.txt registers) )); \
	  macros=$$(( macros + count * $$(figure $$dir/summary.txt macros) )); \
	  area=$$(awk -v a=$$area -v n=$$count -v b=$$(figure $$dir/summary.txt logic_area_um2) 'BEGIN {printf "%.1f", a + n * b}'); \
	  macro_area=$$(awk -v a=$$macro_area -v n=$$count -v b=$$(figure $$dir/summary.txt macro_area_um2) \
	    'BEGIN {printf "%.1f", a + n * b}'); \
	  for check in ss_setup ff_setup ss_hold ff_hold; do \
	    own=worst_$$check; \
	    declare "worst_$$check=$$(awk -v a=$${!own} -v b=$$(figure $$dir/summary.txt worst_$${check}_ws_ps) \
	      'BEGIN {print (b < a) ? b : a}')"; \
	  done; \
	done; \
	for box in $(SYNTH_BOXES) $(SYNTH_BUDGET); do \
	  count=$$(instances $$box); count=$${count:-0}; \
	  [[ " $(SYNTH_BOXES) " == *" $$box "* ]] || (( count > 0 )) || { \
	    echo "synth: FAILED, box $$box is not in the netlist" >&2; exit 1; }; \
	  printf '%-24s %8d\n' $$box $$count; \
	done > $(SYNTH_DIR)/boxes.rpt || exit 1; \
	{ printf '%-22s %s\n' top $(SYNTH_TOP) cells $$cells registers $$registers logic_area_um2 $$area \
	    macros $$macros macro_area_um2 $$macro_area boxes $$own_boxes; \
	  if [[ -n $$kept ]]; then printf '%-22s %s\n' kept "$${kept# }" shell_cells $$own_cells \
	    shell_registers $$own_registers shell_logic_area_um2 $$own_logic_area shell_macros $$own_macros; fi; \
	  if [[ -n $$models ]]; then printf '%-22s %s\n' $$models; fi; \
	  if [[ -n "$(strip $(SYNTH_BUDGET_BOXES))" ]]; then printf '%-22s %s\n' budget_boxes "$(strip $(SYNTH_BUDGET_BOXES))"; fi; \
	  printf '%-22s %s\n' \
	    sta_ss_setup_ws_ps $$setup_ss sta_ss_setup_tns_ps $$setup_tns_ss \
	    sta_ss_hold_ws_ps $$hold_ss sta_ss_hold_tns_ps $$hold_tns_ss \
	    sta_ff_setup_ws_ps $$setup_ff sta_ff_setup_tns_ps $$setup_tns_ff \
	    sta_ff_hold_ws_ps $$hold_ff sta_ff_hold_tns_ps $$hold_tns_ff \
	    sta_critical_start $$sta_start sta_critical_end $$sta_end sta_critical_cells $$sta_depth \
	    worst_ss_setup_ws_ps $$worst_ss_setup worst_ff_setup_ws_ps $$worst_ff_setup \
	    worst_ss_hold_ws_ps $$worst_ss_hold worst_ff_hold_ws_ps $$worst_ff_hold \
	    design_ss_setup_ws_ps $$design_ss_setup design_ff_setup_ws_ps $$design_ff_setup \
	    design_ss_hold_ws_ps $$design_ss_hold design_ff_hold_ws_ps $$design_ff_hold; } > $(SYNTH_DIR)/summary.txt
	@if (( $(SYNTH_GATES) )); then \
	  results=$(SYNTH_DIR)/results.rpt; \
	  wns=$$(awk '$$1 == "worst" && $$2 == "slack" {print $$3}' $$results); \
	  tns=$$(awk '$$1 == "total" && $$3 == "slack" {print $$4}' $$results); \
	  estimate=$$(sed -nE 's/.*FLOW-040.* is met with ([0-9.]+) ps to spare.*/\1/p; s/.*FLOW-040.* is missed by ([0-9.]+) ps.*/-\1/p' \
	    $(SYNTH_DIR)/synth.log | head -1); \
	  start=$$(awk '/^Startpoint/ {sub(/,$$/, "", $$2); print $$2; exit}' $(SYNTH_DIR)/timing.rpt); \
	  end=$$(awk '/^Endpoint/ {sub(/,$$/, "", $$2); print $$2; exit}' $(SYNTH_DIR)/timing.rpt); \
	  depth=$$(awk '/^Endpoint/ {n++} n == 1 && /\(.*\)/ && !/arrival at/ {c++} END {print c + 0}' \
	    $(SYNTH_DIR)/timing.rpt); \
	  for value in "$$wns" "$$tns" "$$estimate" "$$start" "$$end"; do \
	    [[ -n $$value && $$value != none ]] || { \
	      echo "synth: FAILED, a figure is missing from the synthesis reports of $(SYNTH_DIR)"; exit 1; }; \
	  done; \
	  (( depth > 0 )) || { echo "synth: FAILED, no critical path in $(SYNTH_DIR)/timing.rpt"; exit 1; }; \
	  printf '%-22s %s\n' setup_wns_ps $$wns setup_tns_ps $$tns estimate_slack_ps $$estimate \
	    critical_start $$start critical_end $$end critical_cells $$depth >> $(SYNTH_DIR)/summary.txt; \
	fi
	@cat $(SYNTH_DIR)/summary.txt
	@echo "synth: $(SYNTH_TOP) done ($(SYNTH_DIR))"

# =============================================================================
# Whole design
# =============================================================================
# The decoder parts are built once each, the engines first, since the
# window takes its word decoders as cells of their models. The top takes the
# parts as boxes, and the totals add each budgeted part once per instance to
# the figures of the top, which count the engines of its model cells.
synth:
	@for part in $(SYNTH_PARTS) $(SYNTH_BUDGET_PARTS); do \
	  $(MAKE) --no-print-directory synth-part-$$part || exit 1; done
	@$(MAKE) --no-print-directory synth-units
	@$(MAKE) --no-print-directory synth-top
	@$(MAKE) --no-print-directory synth-total

synth-top:
	@$(MAKE) --no-print-directory synth-one SYNTH_TOP=$(TOP) SYNTH_FILES=$(SYNTH_SOURCE)/$(FILELIST) \
	  SYNTH_SKIP=$(SYNTH_SOURCE)/rtl/common/macros/yf_macros.f \
	  SYNTH_BOXES="$(SYNTH_TOP_BOXES)" SYNTH_BUDGET="$(SYNTH_TOP_BUDGET)" SYNTH_MODEL=0 \
	  SYNTH_STAGES=$(SYNTH_STAGES_TOP)

synth-part-%:
	@$(MAKE) --no-print-directory synth-one SYNTH_TOP=$* SYNTH_FILES=$(SYNTH_SOURCE)/$(FILELIST) \
	  SYNTH_SKIP=$(SYNTH_SOURCE)/rtl/common/macros/yf_macros.f \
	  SYNTH_SDC=syn/yf_unit.sdc SYNTH_KEEP="$(SYNTH_KEEP_$*)" SYNTH_BOXES="$(SYNTH_BOXES_$*)" \
	  SYNTH_MODEL=$(if $(filter $*,$(SYNTH_BUDGET_PARTS)),0,1)

# Totals of the top and its parts from the summaries of their runs
synth-total:
	@top=$(SYNTH_BUILD)/$(TOP); \
	figure() { awk -v key=$$2 '$$1 == key {print $$2; exit}' $$1/summary.txt; }; \
	test -f $$top/summary.txt || { echo "synth: missing $$top/summary.txt"; exit 1; }; \
	[[ -z $$(figure $$top budget_boxes) ]] || { \
	  echo "synth: FAILED, $(TOP) was timed with budgets on $$(figure $$top budget_boxes)"; exit 1; }; \
	cells=$$(figure $$top cells); registers=$$(figure $$top registers); area=$$(figure $$top logic_area_um2); \
	macros=$$(figure $$top macros); macro_area=$$(figure $$top macro_area_um2); \
	for check in ss_setup ff_setup ss_hold ff_hold; do \
	  declare "worst_$$check=$$(figure $$top worst_$${check}_ws_ps)"; \
	  [[ -n $$(figure $$top worst_$${check}_ws_ps) ]] || { echo "synth: FAILED, worst_$${check}_ws_ps of $(TOP) is missing"; exit 1; }; \
	done; \
	for check in ss_setup ff_setup ss_hold ff_hold; do \
	  declare "design_$$check=$$(figure $$top design_$${check}_ws_ps)"; \
	  [[ -n $$(figure $$top design_$${check}_ws_ps) ]] || { echo "synth: FAILED, design_$${check}_ws_ps of $(TOP) is missing"; exit 1; }; \
	done; \
	for part in $(SYNTH_TOP_BUDGET); do \
	  count=$$(awk -v name=$$part '$$1 == name {print $$2}' $$top/boxes.rpt); \
	  dir=$(SYNTH_BUILD)/$$part; \
	  test -f $$dir/summary.txt || { echo "synth: missing $$dir/summary.txt"; exit 1; }; \
	  [[ -n $$count ]] || { echo "synth: FAILED, $$part is missing from $$top/boxes.rpt"; exit 1; }; \
	  for key in cells registers logic_area_um2 macros macro_area_um2 $(SYNTH_WORST) $(SYNTH_DESIGN); do \
	    [[ -n $$(figure $$dir $$key) ]] || { echo "synth: FAILED, $$key of $$part is missing"; exit 1; }; \
	  done; \
	  for check in ss_setup ff_setup ss_hold ff_hold; do \
	    own=design_$$check; \
	    declare "design_$$check=$$(awk -v a=$${!own} -v b=$$(figure $$dir design_$${check}_ws_ps) 'BEGIN {print (b < a) ? b : a}')"; \
	  done; \
	  cells=$$(( cells + count * $$(figure $$dir cells) )); \
	  registers=$$(( registers + count * $$(figure $$dir registers) )); \
	  macros=$$(( macros + count * $$(figure $$dir macros) )); \
	  area=$$(awk -v a=$$area -v n=$$count -v b=$$(figure $$dir logic_area_um2) 'BEGIN {printf "%.1f", a + n * b}'); \
	  macro_area=$$(awk -v a=$$macro_area -v n=$$count -v b=$$(figure $$dir macro_area_um2) \
	    'BEGIN {printf "%.1f", a + n * b}'); \
	  for check in ss_setup ff_setup ss_hold ff_hold; do \
	    own=worst_$$check; \
	    declare "worst_$$check=$$(awk -v a=$${!own} -v b=$$(figure $$dir worst_$${check}_ws_ps) 'BEGIN {print (b < a) ? b : a}')"; \
	  done; \
	done; \
	{ printf '%-22s %s\n' top $(TOP) parts "$(SYNTH_PARTS) $(SYNTH_TOP_BUDGET)" cells $$cells registers $$registers \
	    logic_area_um2 $$area macros $$macros macro_area_um2 $$macro_area \
	    worst_ss_setup_ws_ps $$worst_ss_setup worst_ff_setup_ws_ps $$worst_ff_setup \
	    worst_ss_hold_ws_ps $$worst_ss_hold worst_ff_hold_ws_ps $$worst_ff_hold \
	    design_ss_setup_ws_ps $$design_ss_setup design_ff_setup_ws_ps $$design_ff_setup \
	    design_ss_hold_ws_ps $$design_ss_hold design_ff_hold_ws_ps $$design_ff_hold; } | tee $$top/total.txt
	@echo "synth: $(TOP) and its parts done ($(SYNTH_BUILD))"

# Every unit is run even after a failure, and the target fails at the end.
synth-units:
	@mkdir -p $(SYNTH_BUILD)
	@failed=0; \
	for pair in $(SYNTH_UNITS); do \
	  unit=$${pair%%:*}; \
	  lists=$${pair#*:}; \
	  { printf '%s\n' "-F $(abspath $(SYNTH_SOURCE))/rtl/pkg/yf_pkg.f" "-F $(abspath $(SYNTH_SOURCE))/rtl/common/yf_common.f"; \
	    for list in $${lists//,/ }; do echo "-F $(abspath $(SYNTH_SOURCE))/$$list"; done; } > $(SYNTH_BUILD)/$$unit.f; \
	  $(MAKE) --no-print-directory synth-one SYNTH_TOP=$$unit SYNTH_FILES=$(SYNTH_BUILD)/$$unit.f SYNTH_MODEL=0 \
	    SYNTH_SKIP=$(SYNTH_SOURCE)/rtl/common/macros/yf_macros.f \
	    || failed=$$((failed + 1)); \
	done; \
	echo "synth-units: $$failed of $(words $(SYNTH_UNITS)) failed"; \
	(( failed == 0 ))

synth-stc-units:
	@$(MAKE) --no-print-directory synth-units SYNTH_UNITS="$(SYNTH_STC_UNITS)"

# One line per run from the summaries: units, parts, the kept modules of the
# lane and the window, the top and the whole design. Every run of make synth
# and make synth-units must be there. A part counts its model cells and kept
# modules, which follow it once each.
synth-table:
	@figure() { awk -v key=$$2 '$$1 == key {print $$2; exit}' $$1/summary.txt; }; \
	row() { printf '%-34s %10s %9s %12s %7s %12s %9s %9s %8s %8s  %s\n' "$$@"; }; \
	line() { \
	  dir=$$1; name=$$2; target=$$3; \
	  for key in cells registers logic_area_um2 macros macro_area_um2 $(SYNTH_WORST); do \
	    [[ -n $$(figure $$dir $$key) ]] || { echo "synth: FAILED, $$key missing from $$dir/summary.txt"; return 1; }; done; \
	  row "$$name" $$(figure $$dir cells) $$(figure $$dir registers) $$(figure $$dir logic_area_um2) \
	    $$(figure $$dir macros) $$(figure $$dir macro_area_um2) \
	    $$(for key in $(SYNTH_WORST); do figure $$dir $$key; done) "$$target"; }; \
	row run cells registers logic_um2 macros macro_um2 setup_ss setup_ff hold_ss hold_ff target; \
	for pair in $(SYNTH_UNITS); do unit=$${pair%%:*}; \
	  test -f $(SYNTH_BUILD)/$$unit/summary.txt || { echo "synth: FAILED, $$unit has not been run"; exit 1; }; \
	  line $(SYNTH_BUILD)/$$unit $$unit "make synth-units" || exit 1; done; \
	for part in $(SYNTH_PARTS) $(SYNTH_BUDGET_PARTS); do \
	  test -f $(SYNTH_BUILD)/$$part/summary.txt || { echo "synth: FAILED, $$part has not been run"; exit 1; }; \
	  line $(SYNTH_BUILD)/$$part $$part "make synth" || exit 1; \
	  for kept in $(SYNTH_BUILD)/$$part/parts/*/; do \
	    test -f $$kept/summary.txt || continue; \
	    line $$kept "- $$(basename $$kept)" "make synth" || exit 1; done; \
	done; \
	test -f $(SYNTH_BUILD)/$(TOP)/total.txt || { echo "synth: FAILED, make synth has not been run"; exit 1; }; \
	line $(SYNTH_BUILD)/$(TOP) "$(TOP) top run" "make synth" || exit 1; \
	dir=$(SYNTH_BUILD)/$(TOP); \
	total() { awk -v key=$$1 '$$1 == key {print $$2; exit}' $$dir/total.txt; }; \
	for key in cells registers logic_area_um2 macros macro_area_um2 $(SYNTH_WORST); do \
	  [[ -n $$(total $$key) ]] || { echo "synth: FAILED, $$key missing from $$dir/total.txt"; exit 1; }; done; \
	row "whole design" $$(total cells) $$(total registers) $$(total logic_area_um2) $$(total macros) \
	  $$(total macro_area_um2) $$(for key in $(SYNTH_WORST); do total $$key; done) "make synth"
