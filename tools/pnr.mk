# =============================================================================
# pnr.mk : unit layout with laypnr and equivalence with eqcheck
# =============================================================================

# =============================================================================
# Units and settings
# =============================================================================
# The units that no other change is waiting on come first. The framer of
# some 500,000 cells is laid out by its six parts, so that each run stays
# within the cores, memory and time of one job. A unit is a module, or a
# module and a variant (module.variant) whose parameters are given as -G
# words in PNR_PARAMETERS_<unit>.
PNR_RXFRM_PARTS := \
  yf_rxfrm_corr yf_rxfrm_find yf_rxfrm_lock yf_rxfrm_shift yf_rxfrm_pilot yf_rxfrm_words

PNR_STC_WIN_PARTS := \
  yf_stc_win_arrival yf_stc_win_timing yf_stc_win_banks yf_stc_win_decode yf_stc_win_final

PNR_BRD_WIN_PARTS := \
  yf_brd_win_timing yf_brd_win_rings yf_brd_win_egress_row yf_brd_win_arrival yf_brd_win_final \
  yf_brd_win_soft yf_brd_win_soft.decisions yf_brd_win_stage4 yf_brd_win_hard.stage5 \
  yf_brd_win_banks

PNR_PARAMETERS_yf_brd_win_soft.decisions := -G DECISIONS=1
PNR_PARAMETERS_yf_brd_win_hard.stage5    := -G MERGE_FRONT=0 -G MERGE_COLUMN=1

PNR_UNITS ?= \
  yf_siso yf_bch_hd_word $(PNR_RXFRM_PARTS) yf_rxfrm.shell yf_txfrm yf_ingress yf_regs \
  yf_egress yf_ham_sd yf_bch_hd_stc yf_brd_enc yf_stc_enc yf_gang \
  $(PNR_STC_WIN_PARTS) $(PNR_BRD_WIN_PARTS)

PNR_TOOL     := laypnr
PNR_EQ_TOOL  := eqcheck
PNR_BUILD    ?= build/pnr
PNR_FILES    ?= rtl/yf_top.f
PNR_CONFIG   := syn/pnr/config.mk
PNR_REPORT   := syn/pnr/pnr_report.py
PNR_SDC      := syn/pnr/yf_pnr.sdc
PNR_CORES    ?= 3
PNR_THREADS  ?= $(PNR_CORES)

# Each run is capped in address space and wall time, so that a unit too
# large for the machine fails alone.
PNR_MEMORY   ?= 8589934592
PNR_TIMEOUT  ?= 7200
PNR_EQ_WALL  ?= 3600

# Units that need more address space or time than the default, for their
# layout or their proof. make pnr runs one unit at a time, so a single unit
# may take up to 20 GiB of the 24 GiB machine.
PNR_MEMORY_yf_stc_win_arrival         := 15032385536
PNR_MEMORY_yf_stc_win_final           := 15032385536
PNR_MEMORY_yf_stc_win_banks           := 15032385536
PNR_MEMORY_yf_stc_win_decode          := 21474836480
PNR_MEMORY_yf_brd_win_soft            := 15032385536
PNR_MEMORY_yf_brd_win_soft.decisions  := 15032385536

# Units whose flat proof gives no answer within the budget have these
# modules synthesized alone and the rest around them, and the flow flattens
# the joined netlist. The proof then goes in two steps, each module of the
# synthesized netlist against its source module (equiv-parts of equiv.mk),
# and the routed netlist against the synthesized one.
PNR_KEEP_yf_rxfrm_corr := yf_rxfrm_corr_slice

PNR_TIMEOUT_yf_stc_win_final  := 10800
PNR_TIMEOUT_yf_stc_win_decode := 14400

# Units laid out around other units as blocks. Each block comes from its
# own layout in this build, as an abstract LEF, a timing model per corner
# and its final GDS, which make pnr-abstract-<block> writes from the final
# design. Synthesis takes the blocks as cells of their slow models, and the
# routed shell is proved against its source with the blocks as boxes. The
# blocks must therefore come earlier in PNR_UNITS.
PNR_BLOCKS_yf_rxfrm.shell := $(PNR_RXFRM_PARTS)

# Further flow settings of one unit. The tree of the framer shell is built
# without the insertion delays of its blocks: balanced on them, it clocked
# the shell registers up to 740 ps after the edge at WC, which the hold of
# the unit inputs and the paths into the correlator could not take.
PNR_FLOW_yf_rxfrm.shell := CTS_ARGS=-no_insertion_delay

PNR_BLOCK_DIR   = $(abspath $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base)
PNR_BLOCK_FILES = $(foreach block,$(PNR_BLOCKS_$*),$(call PNR_BLOCK_DIR,$(block))/$(block)$(1))
PNR_BLOCK_GDS   = $(foreach block,$(PNR_BLOCKS_$*),$(call PNR_BLOCK_DIR,$(block))/6_final.gds)
PNR_BLOCK_VIEWS = PNR_BLOCK_LEFS="$(call PNR_BLOCK_FILES,.lef)" \
  PNR_BLOCK_LIBS_WC="$(call PNR_BLOCK_FILES,_WC.lib)" PNR_BLOCK_LIBS_BC="$(call PNR_BLOCK_FILES,_BC.lib)" \
  PNR_BLOCK_GDS="$(PNR_BLOCK_GDS)"

PNR_UNIT_MEMORY  = $(or $(PNR_MEMORY_$*),$(PNR_MEMORY))
PNR_UNIT_TIMEOUT = $(or $(PNR_TIMEOUT_$*),$(PNR_TIMEOUT))
PNR_LIMIT        = prlimit --as=$(PNR_UNIT_MEMORY) timeout $(PNR_UNIT_TIMEOUT)

# The synthesis libraries and file list rules of synth.mk are shared.
PNR_LIBS = $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS)) $(SYNTH_MACRO_LIBS)

# One synthesis run: top, further flags, stages, netlist, log and the
# timing models of any blocks, which are read after the libraries
PNR_SYNTH = status=0; \
  $(PNR_LIMIT) gatesyn --top $(1) $(2) $(addprefix --lib ,$(PNR_LIBS) $(6)) \
    --sdc syn/yf_unit.sdc --same-polarity --reset $(SYNTH_RESET) --figures 'pin_trees $(SYNTH_PIN_TREES)' \
    --threads $(PNR_THREADS) --stages $(3) -o $(4) -F $(PNR_FILES) > $(5) 2>&1 || status=$$?; \
  if (( status != 0 )) || grep -q '^ERROR' $(5); then \
    tail -20 $(5); echo "pnr: FAILED, synthesis of $(1) with exit status $$status"; exit 1; fi; \
  grep 'FLOW-040' $(5) || true

.PHONY: pnr

# =============================================================================
# All units
# =============================================================================
# Every unit is run even after a failure, and the target fails at the end.
pnr:
	@mkdir -p $(PNR_BUILD)
	@start=$$(date +%s); failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "pnr: $(words $(PNR_UNITS)) units in $$seconds s, failed:$${failed:- none}" | tee $(PNR_BUILD)/pnr.txt; \
	[[ -z $$failed ]]

# =============================================================================
# One unit
# =============================================================================
# Synthesis writes the stages for the proof. The flow then lays out the
# netlist, the report script checks the sign-off figures, and the routed
# netlist is proved against a reference of the source, in which the library
# cells (macros, clock gates) stay boxes. The proof runs even when sign-off
# fails, and the target fails if either does.
pnr-%: PNR_MODULE = $(firstword $(subst ., ,$*))
pnr-%: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))
	@for tool in gatesyn $(PNR_TOOL) $(PNR_EQ_TOOL) prlimit timeout python3; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool not found"; exit 1; }; done
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for file in $(PNR_FILES) $(PNR_CONFIG) $(PNR_SDC) $(PNR_REPORT) $(SYNTH_MACRO_LIBS); do \
	  test -f $$file || { echo "pnr: missing $$file"; exit 1; }; done
	@dir=$(PNR_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir/synth $$dir/eq/in; \
	date +%s > $$dir/start.txt; \
	echo "pnr: $* from $(PNR_FILES)$(if $(PNR_PARAMETERS_$*), with $(PNR_PARAMETERS_$*))$(if $(PNR_BLOCKS_$*), with the blocks $(PNR_BLOCKS_$*))"

	@# Blocks from their own layouts
	@for block in $(PNR_BLOCKS_$*); do \
	  $(MAKE) --no-print-directory pnr-abstract-$$block || { echo "pnr: FAILED, no views of the block $$block"; exit 1; }; \
	done

	@# Synthesis with the unit constraints, keeping the stages for the proof.
	@# A kept module is built alone first, and the unit then around it as a box.
	@dir=$(PNR_BUILD)/$*; \
	for module in $(PNR_KEEP_$*); do \
	  $(call PNR_SYNTH,$$module,,$$dir/eq/stages/$$module,$$dir/synth/$$module.v,$$dir/synth/$$module.log); \
	done; \
	$(if $(PNR_BLOCKS_$*),$(call PNR_SYNTH,$(PNR_MODULE),$(PNR_PARAMETERS_$*),$$dir/synth/stages,$$dir/synth/$(PNR_MODULE).v,$$dir/synth/synth.log,$(call PNR_BLOCK_FILES,_WC.lib)),$(if $(PNR_KEEP_$*),$(call PNR_SYNTH,$(PNR_MODULE),$(PNR_PARAMETERS_$*) $(addprefix --blackbox ,$(PNR_KEEP_$*)),$$dir/eq/stages/$(PNR_MODULE),$$dir/synth/shell.v,$$dir/synth/synth.log),$(call PNR_SYNTH,$(PNR_MODULE),$(PNR_PARAMETERS_$*),$$dir/eq/in/stages,$$dir/synth/$(PNR_MODULE).v,$$dir/synth/synth.log)))

	@# The shell names the parameters of each box, which the reader of the
	@# flow refuses. They are taken off, and the proof of each kept module
	@# under the parameters of its places checks that they match its build.
	@dir=$(PNR_BUILD)/$*; \
	if [[ -n "$(PNR_KEEP_$*)" ]]; then \
	  awk -v kept="$(PNR_KEEP_$*)" 'BEGIN { count = split(kept, list, " "); for (i = 1; i <= count; i++) box[list[i]] = 1 } \
	    ($$1 in box) && $$2 ~ /^#\(/ { sub(/ #\(.*\) /, " "); places++ } { print } \
	    END { print "pnr: " places + 0 " places of kept modules" > "/dev/stderr" }' $$dir/synth/shell.v \
	    | cat - $(foreach module,$(PNR_KEEP_$*),$$dir/synth/$(module).v) > $$dir/synth/$(PNR_MODULE).v; \
	fi

	@# Layout in the stock flow
	@dir=$(PNR_BUILD)/$*; status=0; \
	$(PNR_LIMIT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_MODULE) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD))/$*/synth/$(PNR_MODULE).v \
	  WORK_HOME=$(abspath $(PNR_BUILD))/$*/flow \
	  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_CORES) $(if $(PNR_BLOCKS_$*),$(PNR_BLOCK_VIEWS)) $(PNR_FLOW_$*) \
	  > $$dir/flow.log 2>&1 || status=$$?; \
	if (( status != 0 )); then \
	  tail -30 $$dir/flow.log; echo "pnr: FAILED, layout of $* with exit status $$status ($$dir/flow.log)"; exit 1; fi

	@$(MAKE) --no-print-directory pnr-check-$*

# The sign-off report and the proof of a finished layout, also alone
pnr-check-%: PNR_MODULE = $(firstword $(subst ., ,$*))
pnr-check-%: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))
	@dir=$(PNR_BUILD)/$*; signoff=0; \
	python3 $(PNR_REPORT) --top $(PNR_MODULE) --run $$dir/flow \
	  | tee $$dir/pnr_report.txt || signoff=1; \
	echo $$signoff > $$dir/signoff.txt; \
	rm -f $$dir/eq/proof.txt $$dir/eq/proof_status.txt
	@$(if $(PNR_BLOCKS_$*),$(PNR_PROOF_BLOCKS),$(if $(PNR_KEEP_$*),$(PNR_PROOF_KEPT),$(PNR_PROOF_FLAT)))
	@dir=$(PNR_BUILD)/$*; signoff=$$(cat $$dir/signoff.txt); \
	test -s $$dir/eq/proof_status.txt || { echo "pnr: FAILED, the proof of $* left no status"; exit 1; }; \
	proof=$$(cat $$dir/eq/proof_status.txt); \
	seconds=$$(( $$(date +%s) - $$(cat $$dir/start.txt) )); \
	echo "pnr: $* signoff $$( (( signoff )) && echo FAILED || echo passed), $$(cat $$dir/eq/proof.txt), $$seconds s in all" \
	  | tee $$dir/result.txt; \
	(( signoff == 0 && proof == 0 ))

# =============================================================================
# Block views
# =============================================================================
# The stock flow writes the abstract LEF and one timing model per corner of
# CORNERS from the final design, its SDC and its extracted parasitics, with
# the clocks propagated, unless all three views are newer than the layout.
# The arcs of a model then carry the latency of the clock tree inside the
# block, and its clock tree path groups give that latency to the tree
# builder of the parent.
pnr-abstract-%: PNR_MODULE = $(firstword $(subst ., ,$*))
pnr-abstract-%:
	@dir=$(PNR_BUILD)/$*; results=$(call PNR_BLOCK_DIR,$*); \
	for file in $$results/6_final.odb $$results/6_final.sdc $$results/6_final.spef $$results/6_final.gds \
	            $$dir/synth/$(PNR_MODULE).v; do \
	  test -f $$file || { echo "pnr: FAILED, no final layout of $* ($$file is missing)"; exit 1; }; done; \
	if [[ -f $$dir/result.txt ]]; then echo "pnr: block $$(sed 's/^pnr: //' $$dir/result.txt)"; \
	else echo "pnr: block $* has no result line of its own run"; fi; \
	views="$$results/$(PNR_MODULE).lef $$results/$(PNR_MODULE)_WC.lib $$results/$(PNR_MODULE)_BC.lib"; \
	fresh=1; for view in $$views; do [[ $$view -nt $$results/6_final.odb && $$view -nt $$results/6_final.spef ]] || fresh=0; done; \
	status=0; \
	if (( fresh )); then echo "pnr: views of $* are newer than its layout"; else \
	rm -f $$views; \
	$(PNR_LIMIT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile do-generate_abstract \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_MODULE) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD))/$*/synth/$(PNR_MODULE).v \
	  WORK_HOME=$(abspath $(PNR_BUILD))/$*/flow \
	  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_CORES) \
	  > $$dir/abstract.log 2>&1 || status=$$?; fi; \
	if (( status != 0 )); then \
	  tail -20 $$dir/abstract.log; echo "pnr: FAILED, views of $* with exit status $$status ($$dir/abstract.log)"; exit 1; fi; \
	test -s $$results/$(PNR_MODULE).lef || { echo "pnr: FAILED, no abstract of $*"; exit 1; }; \
	for corner in WC BC; do \
	  lib=$$results/$(PNR_MODULE)_$$corner.lib; \
	  grep -qE '^ *cell *\( *"?$(PNR_MODULE)"? *\)' $$lib 2> /dev/null \
	    || { echo "pnr: FAILED, no cell $(PNR_MODULE) in the $$corner model of $*"; exit 1; }; \
	  grep -q 'max_clock_tree_path' $$lib \
	    || { echo "pnr: FAILED, the $$corner model of $* has no clock tree latency"; exit 1; }; \
	done; \
	echo "pnr: views of $* in $$results"

# =============================================================================
# Proofs
# =============================================================================
# The routed netlist whole against a reference of the source, in which the
# library cells (macros, clock gates) stay boxes, with the inner stages of
# synthesis as hints
define PNR_PROOF_FLAT
dir=$(PNR_BUILD)/$*; proof=0; \
gatesyn ref --top $(PNR_MODULE) $(PNR_PARAMETERS_$*) $(addprefix --lib ,$(PNR_LIBS)) \
  -o $$dir/eq/in/ref.v --findings $$dir/eq/in/findings.txt -F $(PNR_FILES) \
  > $$dir/eq/ref.log 2>&1 || { tail -20 $$dir/eq/ref.log; echo "pnr: FAILED, reference of $*"; exit 1; }; \
if grep -q '^stop ' $$dir/eq/in/findings.txt; then \
  grep '^stop ' $$dir/eq/in/findings.txt; echo "pnr: FAILED, no reference of $*"; exit 1; fi; \
unknown=$$(grep -cE '^(x|z|undriven|full_case|parallel_case) ' $$dir/eq/in/findings.txt || true); \
netlist=$$(ls $$dir/flow/results/*/$(PNR_MODULE)/base/6_final.v); \
cp $$netlist $$dir/eq/in/net.v; \
gated=$$(grep -c '^ *ICG' $$dir/eq/in/net.v || true); \
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(PNR_MODULE)'"; \
  echo "verilog_design2_top: '$(PNR_MODULE)'"; \
  echo "liberty_files: [$$(for lib in $(abspath $(PNR_LIBS)); do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
  echo "mode: replace"; \
  if (( unknown > 0 )); then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
  echo "coarse_cells: true"; \
  echo "clock: ['i_clk']"; \
  echo "hints: ['in/stages']"; \
  if (( gated > 0 )); then echo "control_rule: off"; fi; \
  echo "threads: $(PNR_THREADS)"; \
  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"; } > $$dir/eq/job.yaml; \
if (( gated > 0 )); then \
  echo "pnr: $* has $$gated clock gates, so the proof runs with control_rule off and checks no glitches or crossings"; fi; \
if (( unknown > 0 )); then \
  grep -E '^(x|z|undriven|full_case|parallel_case) ' $$dir/eq/in/findings.txt | head -5; \
  echo "pnr: the source of $* writes unknown values, so the proof takes them as don't care"; fi; \
( cd $$dir/eq && prlimit --as=$(PNR_UNIT_MEMORY) $(PNR_EQ_TOOL) --config job.yaml > run.log 2>&1 ) || proof=$$?; \
grep -E 'Verdict' $$dir/eq/run.log || tail -5 $$dir/eq/run.log; \
echo "proof exit $$proof" > $$dir/eq/proof.txt; \
echo $$proof > $$dir/eq/proof_status.txt
endef

# A unit with blocks is proved whole, routed netlist against a reference of
# the source in which the blocks are boxes, with the inner stages of its
# synthesis as hints (equiv-one of equiv.mk). The box names are paired on
# instance lines that end with the bracket, so the head of each block
# instance of the routed netlist is put on a line of its own.
define PNR_PROOF_BLOCKS
dir=$(PNR_BUILD)/$*; proof=0; \
netlist=$$(ls $$dir/flow/results/*/$(PNR_MODULE)/base/6_final.v); \
awk -v blocks="$(PNR_BLOCKS_$*)" 'BEGIN { count = split(blocks, list, " "); for (i = 1; i <= count; i++) block[list[i]] = 1 } \
  ($$1 in block) && $$3 ~ /^\(/ { head = $$1 " " $$2; sub(/^[^(]*\(/, ""); print "  " head " ("; print "    " $$0; heads++; next } \
  { print } END { print "pnr: " heads + 0 " block instances in the routed netlist" > "/dev/stderr" }' $$netlist > $$dir/eq/net.v; \
gated=$$(grep -c '^ *ICG' $$dir/eq/net.v || true); \
$(MAKE) --no-print-directory equiv-one EQUIV_TOP=$(PNR_MODULE) EQUIV_PARAMETERS="$(PNR_PARAMETERS_$*)" \
  EQUIV_NETLIST=$$dir/eq/net.v EQUIV_STAGES=$$dir/synth/stages EQUIV_FILES=$(PNR_FILES) \
  EQUIV_BOXES="$(PNR_BLOCKS_$*)" EQUIV_OUT=$$dir/eq/shell EQUIV_GATED=$$(( gated > 0 )) \
  EQUIV_WALL=$(PNR_EQ_WALL) EQUIV_THREADS=$(PNR_THREADS) EQUIV_MEMORY=$(PNR_UNIT_MEMORY) || proof=$$?; \
echo "proof with the blocks as boxes, $$(cat $$dir/eq/shell/result.txt 2> /dev/null || echo 'no result')" > $$dir/eq/proof.txt; \
echo $$proof > $$dir/eq/proof_status.txt
endef

# A unit of PNR_KEEP_<unit> is proved in two steps that together cover the
# routed netlist. Each module of the synthesized netlist is proved against
# its source module with the kept modules inside it as boxes and the stages
# of its own run as hints (equiv-parts, into eq/), and the routed netlist
# whole against the synthesized netlist (eq/routed/). Both netlists hold the
# same gates but for the changes of layout, so the second proof needs no
# hints.
define PNR_PROOF_KEPT
dir=$(PNR_BUILD)/$*; parts=0; routed=0; \
gated=$$(awk -v top=$(PNR_MODULE) '$$1 == "module" { name = $$2; sub(/\(.*$$/, "", name) } \
  name == top && $$1 ~ /^ICG/ { count++ } END { print (count > 0) }' $$dir/synth/$(PNR_MODULE).v); \
$(MAKE) --no-print-directory equiv-parts EQUIV_UNIT=$(PNR_MODULE) EQUIV_PARTS="$(PNR_KEEP_$*)" \
  EQUIV_SOURCE=$$dir/synth EQUIV_PARTS_DIR=$$dir/eq EQUIV_PART_STAGES=$$dir/eq/stages \
  EQUIV_FILES=$(PNR_FILES) EQUIV_GATED=$$gated \
  EQUIV_WALL=$(PNR_EQ_WALL) EQUIV_THREADS=$(PNR_THREADS) EQUIV_MEMORY=$(PNR_UNIT_MEMORY) || parts=1; \
routed_dir=$$dir/eq/routed; rm -rf $$routed_dir; mkdir -p $$routed_dir/in; \
cp $$dir/synth/$(PNR_MODULE).v $$routed_dir/in/synth.v; \
cp $$(ls $$dir/flow/results/*/$(PNR_MODULE)/base/6_final.v) $$routed_dir/in/net.v; \
gated=$$(grep -c '^ *ICG' $$routed_dir/in/net.v || true); \
{ echo "input_paths:"; \
  echo "  - ['in/synth.v']"; \
  echo "  - ['in/net.v']"; \
  echo "verilog_design1_top: '$(PNR_MODULE)'"; \
  echo "verilog_design2_top: '$(PNR_MODULE)'"; \
  echo "liberty_files: [$$(for lib in $(abspath $(PNR_LIBS)); do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "clock: ['i_clk']"; \
  if (( gated > 0 )); then echo "control_rule: off"; fi; \
  echo "threads: $(PNR_THREADS)"; \
  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"; } > $$routed_dir/job.yaml; \
( cd $$(realpath $$routed_dir) && prlimit --as=$(PNR_UNIT_MEMORY) $(PNR_EQ_TOOL) --config job.yaml > run.log 2>&1 ) \
  || routed=$$?; \
grep -E 'Verdict' $$routed_dir/run.log || tail -5 $$routed_dir/run.log; \
echo "proof of the synthesized modules $$( (( parts )) && echo FAILED || echo passed), proof exit $$routed against it" \
  > $$dir/eq/proof.txt; \
echo $$(( parts || routed )) > $$dir/eq/proof_status.txt
endef
