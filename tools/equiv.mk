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
EQUIV_OUT     ?= $(EQUIV_DIR)/equiv

# A kept module written in variants is proved as the netlist module of the
# variant (EQUIV_NET_TOP) against the source module under the parameters of
# that variant (EQUIV_PARAMETERS, as -G words).
EQUIV_NET_TOP    ?= $(EQUIV_TOP)
EQUIV_PARAMETERS ?=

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
              yf_siso yf_rxfrm yf_brd_win_lane
EQUIV_FILES_yf_siso        = $(SYNTH_SOURCE)/$(FILELIST)
EQUIV_FILES_yf_bch_hd_word = $(SYNTH_SOURCE)/$(FILELIST)
EQUIV_GATED_yf_siso        = 1
EQUIV_GATED_yf_bch_hd_stc  = 1

# =============================================================================
# Units by parts
# =============================================================================
# A unit too large for one proof is synthesized again with its parts kept as
# modules, each built once with the ports of its source. Every module of that
# netlist is then proved alone against its source, with the kept modules
# inside it as boxes on both sides: the shell (the unit without the bodies of
# its parts), each part, and each variant of a part under its own parameters.
# Together these proofs cover the netlist of that run, not the flat netlist
# that make synth-units or make synth writes for the unit.
EQUIV_PARTS_yf_siso  := yf_siso_lrp yf_siso_rank yf_siso_metric yf_siso_compete
EQUIV_PARTS_yf_rxfrm := yf_rxfrm_corr yf_rxfrm_corr_slice yf_rxfrm_find yf_rxfrm_lock yf_rxfrm_shift yf_rxfrm_pilot \
                        yf_rxfrm_words
EQUIV_FILES_yf_rxfrm  = $(SYNTH_SOURCE)/$(FILELIST)

# The lane keeps its stages in make synth already, so its proof takes the
# netlist of that run (EQUIV_SOURCE_<unit>) instead of building one.
EQUIV_PARTS_yf_brd_win_lane  := $(SYNTH_KEEP_yf_brd_win_lane)
EQUIV_FILES_yf_brd_win_lane   = $(SYNTH_SOURCE)/$(FILELIST)
EQUIV_SOURCE_yf_brd_win_lane  = $(SYNTH_BUILD)/yf_brd_win_lane

EQUIV_UNIT      ?=
EQUIV_PARTS     ?=
EQUIV_PARTS_DIR  = $(SYNTH_BUILD)/equiv/$(EQUIV_UNIT)
EQUIV_SOURCE    ?= $(EQUIV_PARTS_DIR)/synth

# A module built by a synthesis run of its own, whose stages lie in
# EQUIV_PART_STAGES/<module>, takes them as hints.
EQUIV_PART_STAGES ?=

.PHONY: equiv equiv-one equiv-parts equiv-box-names equiv-planted

equiv:
	@failed=0; \
	for run in $(EQUIV_RUNS); do \
	  $(MAKE) --no-print-directory equiv-$$run || failed=$$((failed + 1)); \
	done; \
	echo "equiv: $$failed of $(words $(EQUIV_RUNS)) failed"; \
	(( failed == 0 ))

equiv-%:
	@$(MAKE) --no-print-directory $(if $(strip $(EQUIV_PARTS_$*)),equiv-parts EQUIV_UNIT=$* \
	  EQUIV_PARTS="$(EQUIV_PARTS_$*)" $(if $(EQUIV_SOURCE_$*),EQUIV_SOURCE=$(EQUIV_SOURCE_$*)),equiv-one) EQUIV_TOP=$* \
	  EQUIV_FILES=$(or $(EQUIV_FILES_$*),$(SYNTH_BUILD)/$*.f) EQUIV_GATED=$(or $(EQUIV_GATED_$*),0)

equiv-one: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))
	@for tool in $(SYNTH_TOOL) eqcheck prlimit; do \
	  command -v $$tool > /dev/null || { echo "equiv: $$tool not found"; exit 1; }; done
	@for file in $(EQUIV_NETLIST) $(EQUIV_FILES) $(if $(EQUIV_STAGES),$(EQUIV_STAGES)/ladder.txt); do \
	  test -f $$file || { echo "equiv: FAILED, missing $$file"; exit 1; }; done
	@rm -rf $(EQUIV_OUT); mkdir -p $(EQUIV_OUT)/in
	@echo "equiv: $(EQUIV_TOP) from $(EQUIV_NETLIST)$(if $(EQUIV_BOXES), with boxes $(EQUIV_BOXES))"

	@# Reference from the RTL, with the macros and boxes left as boxes
	@$(SYNTH_TOOL) ref --top $(EQUIV_TOP) $(EQUIV_PARAMETERS) $(addprefix --lib ,$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))) \
	  $(addprefix --blackbox ,$(SYNTH_MACROS) $(EQUIV_BOXES)) $(if $(EQUIV_BOXES),--boxes-by-parameters) \
	  --findings $(EQUIV_OUT)/in/findings.txt -o $(EQUIV_OUT)/in/ref.v -F $(EQUIV_FILES) \
	  > $(EQUIV_OUT)/ref.log 2>&1 || { tail -20 $(EQUIV_OUT)/ref.log; echo "equiv: FAILED, no reference"; exit 1; }
	@! grep -E '^(stop|z|latch) ' $(EQUIV_OUT)/in/findings.txt || { \
	  echo "equiv: FAILED, the reference has findings that this job does not allow"; exit 1; }

	@# Where the source leaves a value unknown (a read past the end, say), the
	@# netlist may hold any value there, so the job takes such values as don't
	@# care, as the verdict line then says.
	@if grep -E '^(x|undriven|full_case|parallel_case) ' $(EQUIV_OUT)/in/findings.txt; then \
	  echo "equiv: the source of $(EQUIV_TOP) leaves values unknown, taken as don't care"; fi

	@# The checker refuses links and inputs in its own folder, so the netlist
	@# and stages are copied one folder below it.
	@cp $(EQUIV_NETLIST) $(EQUIV_OUT)/in/net.v
	@if [[ -n "$(strip $(EQUIV_BOXES))" ]]; then $(MAKE) --no-print-directory equiv-box-names; fi
	@$(if $(EQUIV_STAGES),cp -r $(EQUIV_STAGES) $(EQUIV_OUT)/in/stages,true)
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(EQUIV_TOP)'"; \
	   echo "verilog_design2_top: '$(EQUIV_NET_TOP)'"; \
	   echo "liberty_files: [$$(for lib in $(abspath $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))); do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
	   echo "mode: replace"; \
	   if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQUIV_OUT)/in/findings.txt; \
	   then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	   echo "coarse_cells: true"; \
	   if grep -qE '^[[:space:]]*input[[:space:]]+i_clk;' $(EQUIV_OUT)/in/ref.v; then echo "clock: ['i_clk']"; fi; \
	   if (( $(EQUIV_GATED) )); then echo "control_rule: off"; fi; \
	   $(if $(EQUIV_STAGES),echo "hints: ['in/stages']";) \
	   echo "budget_wall_s: $(EQUIV_WALL)"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "report_json: 'report.json'"; } > $(EQUIV_OUT)/job.yaml

	@status=0; \
	(cd $$(realpath $(EQUIV_OUT)) && prlimit --as=$(EQUIV_MEMORY) eqcheck --config job.yaml) \
	  > $(EQUIV_OUT)/eqcheck.log 2>&1 || status=$$?; \
	verdict=$$(grep -o 'Verdict: .*' $(EQUIV_OUT)/eqcheck.log | tail -1); \
	echo "$(EQUIV_NET_TOP) exit $$status $${verdict:-no verdict}" > $(EQUIV_OUT)/result.txt; \
	if (( status != 0 )); then \
	  tail -5 $(EQUIV_OUT)/eqcheck.log; \
	  echo "equiv: FAILED, $(EQUIV_TOP) exit $$status ($(EQUIV_OUT)/eqcheck.log)"; exit 1; fi; \
	echo "equiv: $(EQUIV_TOP) equivalent, $${verdict:-no verdict}"

# The reference names a box with several sets of parameters by a hash of its
# own, and synthesis names the variants of a kept module by another. Each box
# instance of the netlist takes the name of the box at the same instance of
# the reference, and a variant that would take two names stops the check.
# variants.txt gives each variant with the -G words of its parameters.
equiv-box-names:
	@awk -v boxes="$(EQUIV_BOXES)" -v variants=$(EQUIV_OUT)/variants.txt ' \
	  function base(name) { sub(/__[0-9a-f]+$$/, "", name); return name } \
	  function number(text,  digits, radix, total, i) { \
	    if (text ~ /^[0-9]+$$/) return text + 0; \
	    if (!match(text, /^[0-9]*'"'"'s?[hdbHDB]/)) return ""; \
	    radix = tolower(substr(text, RLENGTH, 1)); digits = tolower(substr(text, RLENGTH + 1)); \
	    gsub(/_/, "", digits); radix = (radix == "h") ? 16 : (radix == "b") ? 2 : 10; total = 0; \
	    for (i = 1; i <= length(digits); i++) { \
	      d = index("0123456789abcdef", substr(digits, i, 1)) - 1; \
	      if (d < 0 || d >= radix) return ""; total = total * radix + d; } \
	    return total } \
	  BEGIN { count = split(boxes, list, " "); for (i = 1; i <= count; i++) kept[list[i]] = 1 } \
	  FILENAME ~ /boxes$$/ { \
	    if ($$1 != "//" || $$2 !~ /:$$/) next; name = $$2; sub(/:$$/, "", name); words = ""; rest = $$0; \
	    while (match(rest, /\.[A-Za-z_][A-Za-z0-9_]*\([^()]*\)/)) { \
	      pair = substr(rest, RSTART + 1, RLENGTH - 2); rest = substr(rest, RSTART + RLENGTH); \
	      split(pair, part, "("); value = number(part[2]); \
	      if (value == "") { print "equiv: parameter " pair " of " name " is not a plain number"; failed = 1; exit 1 } \
	      words = words " -G " part[1] "=" value } \
	    parameters[name] = words; next } \
	  FILENAME ~ /ref\.v$$/ { if ($$NF == "(" && base($$1) in kept) { reference[$$2] = $$1; boxed++ } next } \
	  $$NF == "(" && base($$1) in kept { \
	    if (!($$2 in reference)) { print "equiv: box " $$2 " of the netlist is not in the reference"; failed = 1; exit 1 } \
	    name = reference[$$2]; \
	    if ($$1 in renamed && renamed[$$1] != name) { print "equiv: " $$1 " stands for " renamed[$$1] " and " name; failed = 1; exit 1 } \
	    renamed[$$1] = name; matched++; sub(/^[[:space:]]*[^[:space:]]+/, "  " name) } \
	  { print > FILENAME ".renamed" } \
	  END { \
	    if (failed) exit 1; \
	    if (matched != boxed) { print "equiv: " boxed " boxes in the reference and " matched " in the netlist"; exit 1 } \
	    for (name in renamed) print name, renamed[name], parameters[renamed[name]] > variants }' \
	  $(EQUIV_OUT)/in/ref.v.boxes $(EQUIV_OUT)/in/ref.v $(EQUIV_OUT)/in/net.v \
	  || { echo "equiv: FAILED, the boxes of $(EQUIV_NET_TOP) do not pair"; exit 1; }
	@mv $(EQUIV_OUT)/in/net.v.renamed $(EQUIV_OUT)/in/net.v

# One unit by parts. Synthesis runs the script of make synth without its
# timing, unless the unit takes the netlist of another run (EQUIV_SOURCE).
equiv-parts: $(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))
	@test -n "$(EQUIV_UNIT)" -a -n "$(strip $(EQUIV_PARTS))" || { echo "equiv: FAILED, no unit or parts given"; exit 1; }
	@rm -rf $(EQUIV_PARTS_DIR)/modules $(EQUIV_PARTS_DIR)/proofs $(EQUIV_PARTS_DIR)/summary.txt
	@mkdir -p $(EQUIV_PARTS_DIR)/modules $(EQUIV_PARTS_DIR)/proofs
	@if [[ $(EQUIV_SOURCE) == $(EQUIV_PARTS_DIR)/synth ]]; then \
	  rm -rf $(EQUIV_SOURCE); mkdir -p $(EQUIV_SOURCE); \
	  echo "equiv: synthesis of $(EQUIV_UNIT) keeping $(EQUIV_PARTS)"; \
	  status=0; \
	  $(SYNTH_LIMIT) $(SYNTH_TOOL) tools/synth.tcl top=$(EQUIV_UNIT) files=$(EQUIV_FILES) sdc=syn/yf_unit.sdc \
	    out=$(EQUIV_SOURCE) period=$(SYNTH_PERIOD) reset=$(SYNTH_RESET) threads=$(SYNTH_THREADS) \
	    libs="$(call SYNTH_PLAIN,$(SYNTH_LIBS_SS))" macros="$(SYNTH_MACRO_LIBS)" \
	    skip="$(SYNTH_SOURCE)/rtl/common/macros/yf_macros.f" pin_trees=$(SYNTH_PIN_TREES) \
	    keep="$(EQUIV_PARTS)" > $(EQUIV_SOURCE)/synth.log 2>&1 || status=$$?; \
	  if (( status != 0 )) || grep -q '^ERROR' $(EQUIV_SOURCE)/synth.log; then \
	    tail -20 $(EQUIV_SOURCE)/synth.log; echo "equiv: FAILED, synthesis of $(EQUIV_UNIT) with exit status $$status"; exit 1; fi; \
	fi

	@# One file per module, each of which must be the unit or a kept part.
	@# Inner stages of a run that holds the unit whole pair with none of
	@# these proofs, so they are taken as hints only from EQUIV_PART_STAGES.
	@netlist=$(EQUIV_SOURCE)/$(EQUIV_UNIT).v; folder=$(EQUIV_PARTS_DIR)/modules; \
	test -s $$netlist || { echo "equiv: FAILED, missing $$netlist"; exit 1; }; \
	awk -v folder=$$folder '$$1 == "module" { name = $$2; sub(/\(.*$$/, "", name); file = folder "/" name ".v" } \
	     file != "" { print > file } $$1 == "endmodule" { close(file); file = "" }' $$netlist; \
	test -s $$folder/$(EQUIV_UNIT).v || { echo "equiv: FAILED, no module $(EQUIV_UNIT) in $$netlist"; exit 1; }; \
	for file in $$folder/*.v; do \
	  module=$$(basename $$file .v); kept=0; \
	  for part in $(EQUIV_UNIT) $(EQUIV_PARTS); do [[ $$module == $$part || $$module == $${part}__* ]] && kept=1; done; \
	  (( kept )) || { echo "equiv: FAILED, module $$module of $$netlist is not a kept part"; exit 1; }; \
	done

	@# The unit first, then each module that a proved parent has placed, with
	@# the parameters of its places there
	@dir=$(EQUIV_PARTS_DIR); pending="$$(ls $$dir/modules | sed 's/\.v$$//' | grep -vx $(EQUIV_UNIT) || true)"; \
	prove() { \
	  module=$$1; parameters=$$2; gated=$$3; file=$$dir/modules/$$module.v; boxes=""; stages=""; \
	  if [[ -n "$(EQUIV_PART_STAGES)" && -f $(EQUIV_PART_STAGES)/$$module/ladder.txt ]]; then \
	    stages=$(EQUIV_PART_STAGES)/$$module; fi; \
	  for part in $(EQUIV_PARTS); do \
	    grep -qE "^[[:space:]]+$$part(__[0-9a-f]+)?[[:space:]]" $$file && boxes="$$boxes $$part"; done; \
	  $(MAKE) --no-print-directory equiv-one EQUIV_TOP=$$(echo $$module | sed -E 's/__[0-9a-f]+$$//') \
	    EQUIV_NET_TOP=$$module EQUIV_NETLIST=$$file EQUIV_STAGES=$$stages EQUIV_FILES=$(EQUIV_FILES) \
	    EQUIV_BOXES="$${boxes# }" EQUIV_PARAMETERS="$$parameters" EQUIV_OUT=$$dir/proofs/$$module EQUIV_GATED=$$gated \
	    || true; \
	  mkdir -p $$dir/proofs/$$module; test -f $$dir/proofs/$$module/result.txt || echo "$$module exit - no proof" > $$dir/proofs/$$module/result.txt; }; \
	prove $(EQUIV_UNIT) "" $(EQUIV_GATED); \
	progress=1; \
	while [[ -n $$pending ]] && (( progress )); do \
	  progress=0; left=""; variants=$$(cat $$dir/proofs/*/variants.txt 2>/dev/null || true); \
	  for module in $$pending; do \
	    places=$$(printf '%s\n' "$$variants" | awk -v m=$$module '$$1 == m {$$1 = ""; $$2 = ""; print}' | sort -u); \
	    if [[ -z $$(printf '%s\n' "$$variants" | awk -v m=$$module '$$1 == m') ]]; then left="$$left $$module"; continue; fi; \
	    if (( $$(printf '%s\n' "$$places" | wc -l) > 1 )); then \
	      mkdir -p $$dir/proofs/$$module; echo "$$module exit - places under unlike parameters" > $$dir/proofs/$$module/result.txt; \
	      progress=1; continue; fi; \
	    gated=0; grep -q '^ *ICG' $$dir/modules/$$module.v && gated=1; \
	    prove $$module "$$(echo $$places)" $$gated; progress=1; \
	  done; \
	  pending="$${left# }"; \
	done; \
	for module in $$pending; do \
	  mkdir -p $$dir/proofs/$$module; echo "$$module exit - placed by no proved module" > $$dir/proofs/$$module/result.txt; done

	@# Summary: cells of each module without its kept modules, wall time (s)
	@# and peak memory (MB) of its proof, and its result
	@dir=$(EQUIV_PARTS_DIR); \
	printf '%-32s %9s %7s %7s  %s\n' module cells wall_s rss_mb result > $$dir/summary.txt; \
	for file in $$dir/modules/*.v; do \
	  module=$$(basename $$file .v); \
	  cells=$$(awk -v parts="$(EQUIV_PARTS)" 'BEGIN { split(parts, list, " "); for (i in list) kept[list[i]] = 1 } \
	    /^  [A-Za-z]/ && $$NF == "(" { name = $$1; sub(/__[0-9a-f]+$$/, "", name); if (!(name in kept)) n++ } END { print n + 0 }' $$file); \
	  result=$$(cat $$dir/proofs/$$module/result.txt); \
	  figures=$$(python3 -c 'import json, sys; r = json.load(open(sys.argv[1]))["resources"]; \
	    print(round(r["wall_s"]), round(r["peak_rss_mb"]))' $$dir/proofs/$$module/report.json 2> /dev/null || echo "- -"); \
	  printf '%-32s %9s %7s %7s  %s\n' $$module $$cells $$figures "$${result#$$module }"; \
	done >> $$dir/summary.txt; \
	cat $$dir/summary.txt; \
	proofs=$$(( $$(wc -l < $$dir/summary.txt) - 1 )); failed=$$(tail -n +2 $$dir/summary.txt | grep -cv ' exit 0 ' || true); \
	echo "equiv: $(EQUIV_UNIT) by parts, $$failed of $$proofs proofs failed ($$dir/summary.txt)"; \
	(( failed == 0 ))

# A deliberate test difference, to show that boxes hide none: the proof of
# one module of a unit by parts (EQUIV_PLANT_MODULE) is run again with its
# job and reference, on a copy of its netlist in which the first cell of
# EQUIV_PLANT_FROM is EQUIV_PLANT_TO. It passes only if that proof finds a
# difference (exit 1). EQUIV_PLANT_PROOF names the folder of another proof
# with the same layout, such as that of a routed netlist.
EQUIV_PLANT_MODULE ?=
EQUIV_PLANT_FROM   ?= NAND2xp33_ASAP7_75t_R
EQUIV_PLANT_TO     ?= AND2x2_ASAP7_75t_R
EQUIV_PLANT_PROOF  ?= $(EQUIV_PARTS_DIR)/proofs/$(EQUIV_PLANT_MODULE)
EQUIV_PLANT_DIR    ?= $(EQUIV_PARTS_DIR)/planted/$(EQUIV_PLANT_MODULE)

equiv-planted:
	@proof=$(EQUIV_PLANT_PROOF); \
	for file in $$proof/job.yaml $$proof/in/net.v; do \
	  test -f $$file || { echo "equiv: FAILED, missing $$file"; exit 1; }; done; \
	rm -rf $(EQUIV_PLANT_DIR); mkdir -p $(EQUIV_PLANT_DIR); \
	cp $$proof/job.yaml $(EQUIV_PLANT_DIR)/; cp -r $$proof/in $(EQUIV_PLANT_DIR)/in; \
	awk -v from=$(EQUIV_PLANT_FROM) -v to=$(EQUIV_PLANT_TO) \
	  '!done && $$1 == from && NF >= 3 { sub(from, to); print "equiv: planted " $$2 > "/dev/stderr"; done = 1 } { print } \
	   END { exit !done }' $$proof/in/net.v > $(EQUIV_PLANT_DIR)/in/net.v \
	  || { echo "equiv: FAILED, no $(EQUIV_PLANT_FROM) in $(EQUIV_PLANT_MODULE)"; exit 1; }
	@status=0; \
	(cd $$(realpath $(EQUIV_PLANT_DIR)) && prlimit --as=$(EQUIV_MEMORY) eqcheck --config job.yaml) \
	  > $(EQUIV_PLANT_DIR)/eqcheck.log 2>&1 || status=$$?; \
	verdict=$$(grep -o 'Verdict: .*' $(EQUIV_PLANT_DIR)/eqcheck.log | tail -1); \
	echo "$(EQUIV_PLANT_MODULE) planted exit $$status $${verdict:-no verdict}" | tee $(EQUIV_PLANT_DIR)/result.txt; \
	(( status == 1 )) || { echo "equiv: FAILED, the planted difference in $(EQUIV_PLANT_MODULE) was not found"; exit 1; }
