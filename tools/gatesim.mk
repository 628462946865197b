# =============================================================================
# gatesim.mk : poppy runs of synthesized netlists
# =============================================================================

# =============================================================================
# Design
# =============================================================================
# One test of dv/tests/*.list runs on netlists in place of the RTL. The lists
# and files of GATESIM_DROP are left out of the test's own lists at any depth
# of -F, and the netlists, the ASAP7 cell models, the macro models and the
# lists of GATESIM_ADD take their place. The whole design is the top run with
# the netlists of its parts.
#
# The testbench reads nets inside the top only where GATE_LEVEL is not
# defined. The cover points are bound to nets inside the units, so
# yf_cover.sv is left out.
GATESIM_TEST     ?= rx_clean_loopback
GATESIM_NETLISTS ?= $(SYNTH_BUILD)/$(TOP)/$(TOP).v \
                    $(foreach part,$(SYNTH_PARTS) $(SYNTH_BUDGET_PARTS),$(SYNTH_BUILD)/$(part)/$(part).v)
GATESIM_DROP     ?= rtl/yf_top.f dv/tb/yf_cover.sv
GATESIM_ADD      ?= rtl/pkg/yf_pkg.f
GATESIM_CHECKS   ?= dv/tb/yf_gate_reset_check.sv
GATESIM_TOPS     ?= yf_gate_reset_check
GATESIM_DEFINES  ?= GATE_LEVEL
GATESIM_DIR      ?= build/gatesim/$(GATESIM_TEST)
GATESIM_TIMEOUT  ?= 3600
GATESIM_MEMORY   ?= 9663676416

# Parameters that an RTL parent sets on a netlist, each as module:NAME=VALUE
# with a decimal value. The run declares each in a copy of the netlist, with
# an elaboration error where the parent sets another value than the one that
# the netlist was built with.
GATESIM_PARAMETERS ?= yf_rxfrm:STAIRCASE=1 yf_bch_hd_word:M=8 yf_bch_hd_word:POLY=285 \
                      yf_bch_hd_stc:M=10 yf_bch_hd_stc:POLY=1033 yf_bch_hd_stc:N=1022

# A mixed run keeps the top in RTL and takes the netlists of units of make
# synth-units (GATESIM_UNITS) in place of their lists. Netlists of decoder
# parts join them by GATESIM_PART_NETLISTS, with the sources that they
# replace in GATESIM_PART_DROP.
comma := ,
GATESIM_UNITS         ?=
GATESIM_PART_NETLISTS ?=
GATESIM_PART_DROP     ?=
ifneq ($(strip $(GATESIM_UNITS)),)
GATESIM_NETLISTS = $(foreach unit,$(GATESIM_UNITS),$(SYNTH_BUILD)/$(unit)/$(unit).v) $(GATESIM_PART_NETLISTS)
GATESIM_DROP     = dv/tb/yf_cover.sv $(GATESIM_PART_DROP) \
                   $(foreach unit,$(GATESIM_UNITS),$(subst $(comma), ,$(patsubst $(unit):%,%,$(filter $(unit):%,$(SYNTH_UNITS)))))
endif

# The cell models run without their specify blocks, so that every register
# starts from x and no timing check fires on a netlist without delays.
GATESIM_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATESIM_MACROS = rtl/common/macros/yf_macros.f

.PHONY: gatesim gatesim-unit

gatesim:
	@test -n "$(FLOW_HOME)" || { echo "gatesim: FLOW_HOME is not set"; exit 1; }
	@command -v $(SIM_TOOL) > /dev/null || { echo "gatesim: $(SIM_TOOL) not found"; exit 1; }
	@for file in $(GATESIM_NETLISTS) $(GATESIM_CELLS) $(GATESIM_MACROS) $(GATESIM_ADD) $(GATESIM_CHECKS); do \
	  test -f $$file || { echo "gatesim: FAILED, missing $$file"; exit 1; }; done
	@rm -rf $(GATESIM_DIR); mkdir -p $(GATESIM_DIR)

	@# The test's line: name | lists | top | seeds | plusargs | pre | post | known
	@line=$$(awk -F'|' -v name=$(GATESIM_TEST) '$$0 !~ /^#/ { n = $$1; gsub(/[ \t]/, "", n); if (n == name) { print; exit } }' \
	  dv/tests/*.list); \
	[[ -n $$line ]] || { echo "gatesim: FAILED, no test $(GATESIM_TEST) in dv/tests"; exit 1; }; \
	field() { echo "$$line" | awk -F'|' -v k=$$1 '{ v = $$k; sub(/^[ \t]+/, "", v); sub(/[ \t]+$$/, "", v); print v }'; }; \
	lists=$$(field 2); top=$$(field 3 | awk '{print $$1}'); seed=$$(field 4 | awk '{print $$1}'); \
	plusargs=$$(field 5); pre=$$(field 6); post=$$(field 7); \
	[[ $$plusargs == - ]] && plusargs=""; \
	netlists=""; \
	for file in $(GATESIM_NETLISTS); do \
	  path=$$(realpath $$file); \
	  for entry in $(GATESIM_PARAMETERS); do \
	    module=$${entry%%:*}; setting=$${entry#*:}; \
	    grep -q "^module $$module(" $$path || continue; \
	    copy=$(abspath $(GATESIM_DIR))/$$(basename $$path); \
	    [[ $$path == $$copy ]] || cp $$path $$copy; path=$$copy; \
	    awk -v module=$$module -v name=$${setting%%=*} -v value="$${setting#*=}" \
	      '$$1 == "module" { n = $$2; sub(/\(.*$$/, "", n); inside = (n == module) } { print } \
	       inside && /\);[ \t]*$$/ { print "  parameter " name " = " value ";"; \
	         print "  if (" name " !== " value ") begin : g_built_" name; \
	         print "    $$error(\"" module ": netlist built with " name " = " value "\");"; \
	         print "  end"; inside = 0 }' $$path > $$path.part; \
	    mv $$path.part $$path; \
	  done; \
	  netlists="$$netlists $$path"; \
	done; \
	drop=" $$(for item in $(GATESIM_DROP); do realpath $$item; done | tr '\n' ' ') "; \
	expand() { \
	  local folder=$$(dirname $$1) word next path; \
	  while read -r word next; do \
	    [[ -z $$word ]] && continue; \
	    if [[ $$word == -F ]]; then \
	      path=$$(realpath $$folder/$$next); [[ $$drop == *" $$path "* ]] || expand $$path; \
	    elif [[ $$word == -* ]]; then echo "$$word $$next"; \
	    else path=$$(realpath $$folder/$$word); [[ $$drop == *" $$path "* ]] || echo $$path; fi; \
	  done < <(sed -e 's#//.*##' $$1); }; \
	{ for list in $(GATESIM_ADD) $(GATESIM_MACROS); do expand $$(realpath $$list); done; \
	  echo $$netlists | tr ' ' '\n'; \
	  for file in $(GATESIM_CELLS) $(GATESIM_CHECKS); do realpath $$file; done; \
	  for item in $$lists; do \
	    path=$$(realpath $$item); \
	    [[ $$drop == *" $$path "* ]] && continue; \
	    if [[ $$path == *.f ]]; then expand $$path; else echo $$path; fi; \
	  done; } | awk '!seen[$$0]++' > $(GATESIM_DIR)/files.f; \
	echo "gatesim: $(GATESIM_TEST) seed $$seed on $(words $(GATESIM_NETLISTS)) netlists ($(GATESIM_DIR))"; \
	export YF_ROOT=$(CURDIR) YF_TEST=$(GATESIM_TEST) YF_SEED=$$seed YF_RUN_DIR=$(abspath $(GATESIM_DIR)); \
	cd $(GATESIM_DIR); \
	if [[ $$pre != - ]]; then \
	  bash -c "$$pre" > pre.log 2>&1 || { tail -5 pre.log; echo "gatesim: FAILED in the pre-command"; exit 1; }; fi; \
	status=0; \
	/usr/bin/time -f '%e %M' -o usage.txt prlimit --as=$(GATESIM_MEMORY) timeout $(GATESIM_TIMEOUT) \
	  $(SIM_TOOL) sim -f files.f --top $$top $(addprefix --top ,$(GATESIM_TOPS)) $(addprefix -D ,$(GATESIM_DEFINES)) \
	  -nospecify --seed $$seed --threads 1 $$plusargs > sim.log 2>&1 || status=$$?; \
	read -r seconds kilobytes < <(tail -1 usage.txt); \
	echo "gatesim: simulation exit $$status after $$seconds s, peak memory $$((kilobytes / 1024)) MB"; \
	if (( status == 124 )); then echo "gatesim: FAILED, stopped after $(GATESIM_TIMEOUT) s"; exit 1; fi; \
	if (( status != 0 )) || ! grep -qE '^\s*TEST PASSED\s*$$' sim.log \
	   || grep -qE 'TEST FAILED|\bError\b|^\s*%?ERROR\b' sim.log || grep -qiE '\berror:|assertion\b.*\bfail|\bfailed assertion' sim.log; then \
	  grep -iE 'error|fail' sim.log | head -10; tail -5 sim.log; \
	  echo "gatesim: FAILED ($(GATESIM_DIR)/sim.log)"; exit 1; fi; \
	if [[ $$post != - ]]; then \
	  bash -c "$$post" > post.log 2>&1 || { tail -5 post.log; echo "gatesim: FAILED in the post-command"; exit 1; }; fi; \
	grep -hE '^[0-9]+ checks, [0-9]+ failed, [0-9]+ cycles' sim.log || true; \
	for check in $(GATESIM_TOPS); do \
	  grep -h "^$$check: .* known in [0-9]* cycles" sim.log || { echo "gatesim: FAILED, no result of $$check"; exit 1; }; done; \
	echo "gatesim: $(GATESIM_TEST) passed on the netlists"

# One unit alone on its own netlist, in a test whose testbench reads only the
# ports of the unit (GATESIM_UNIT, GATESIM_UNIT_TEST, GATESIM_UNIT_LIST).
GATESIM_UNIT      ?= yf_rxfrm
GATESIM_UNIT_TEST ?= rxfrm_loopback
GATESIM_UNIT_LIST ?= rtl/rx/yf_rxfrm.f

gatesim-unit:
	@$(MAKE) --no-print-directory gatesim GATESIM_TEST=$(GATESIM_UNIT_TEST) \
	  GATESIM_NETLISTS=$(SYNTH_BUILD)/$(GATESIM_UNIT)/$(GATESIM_UNIT).v \
	  GATESIM_DROP="rtl/common/yf_common.f $(GATESIM_UNIT_LIST)" GATESIM_ADD= GATESIM_CHECKS= GATESIM_TOPS= \
	  GATESIM_DIR=build/gatesim/$(GATESIM_UNIT_TEST)
