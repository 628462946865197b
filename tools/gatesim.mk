# =============================================================================
# gatesim.mk : poppy runs of synthesized netlists
# =============================================================================

# =============================================================================
# Design
# =============================================================================
# One test of dv/tests/*.list runs on netlists in place of the RTL. The lists
# of GATESIM_DROP are left out of the test's own lists (also where a list
# names them with -F), and the netlists, the ASAP7 cell models, the macro
# models and the lists of GATESIM_ADD take their place. The whole design is
# the top run with the netlists of its parts.
GATESIM_TEST     ?= rx_clean_loopback
GATESIM_NETLISTS ?= $(SYNTH_BUILD)/$(TOP)/$(TOP).v \
                    $(foreach part,$(SYNTH_PARTS) $(SYNTH_BUDGET_PARTS),$(SYNTH_BUILD)/$(part)/$(part).v)
GATESIM_DROP     ?= rtl/yf_top.f
GATESIM_ADD      ?= rtl/pkg/yf_pkg.f
GATESIM_CHECKS   ?= dv/tb/yf_gate_reset_check.sv
GATESIM_TOPS     ?= yf_gate_reset_check
GATESIM_DIR      ?= build/gatesim/$(GATESIM_TEST)
GATESIM_TIMEOUT  ?= 3600
GATESIM_MEMORY   ?= 9663676416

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
	drop=" $$(for list in $(GATESIM_DROP); do realpath $$list; done | tr '\n' ' ') "; \
	{ for file in $(GATESIM_NETLISTS) $(GATESIM_CELLS) $(GATESIM_CHECKS); do realpath $$file; done; \
	  for list in $(GATESIM_MACROS) $(GATESIM_ADD); do echo "-F $$(realpath $$list)"; done; \
	  for item in $$lists; do \
	    path=$$(realpath $$item); \
	    [[ $$drop == *" $$path "* ]] && continue; \
	    if [[ $$path == *.f ]]; then \
	      folder=$$(dirname $$path); \
	      sed -e 's#//.*##' $$path | while read -r word next; do \
	        [[ -z $$word ]] && continue; \
	        if [[ $$word == -F ]]; then \
	          nested=$$(realpath $$folder/$$next); \
	          [[ $$drop == *" $$nested "* ]] || echo "-F $$nested"; \
	        elif [[ $$word == -* ]]; then echo "$$word $$next"; \
	        else realpath $$folder/$$word; fi; \
	      done; \
	    else echo $$path; fi; \
	  done; } > $(GATESIM_DIR)/files.f; \
	echo "gatesim: $(GATESIM_TEST) seed $$seed on $(words $(GATESIM_NETLISTS)) netlists ($(GATESIM_DIR))"; \
	export YF_ROOT=$(CURDIR) YF_TEST=$(GATESIM_TEST) YF_SEED=$$seed YF_RUN_DIR=$(abspath $(GATESIM_DIR)); \
	cd $(GATESIM_DIR); \
	if [[ $$pre != - ]]; then \
	  bash -c "$$pre" > pre.log 2>&1 || { tail -5 pre.log; echo "gatesim: FAILED in the pre-command"; exit 1; }; fi; \
	started=$$SECONDS; status=0; \
	prlimit --as=$(GATESIM_MEMORY) timeout $(GATESIM_TIMEOUT) \
	  $(SIM_TOOL) sim -f files.f --top $$top $(addprefix --top ,$(GATESIM_TOPS)) -nospecify --seed $$seed --threads 1 \
	  $$plusargs > sim.log 2>&1 || status=$$?; \
	echo "gatesim: simulation exit $$status after $$((SECONDS - started)) s"; \
	if (( status == 124 )); then echo "gatesim: FAILED, stopped after $(GATESIM_TIMEOUT) s"; exit 1; fi; \
	if (( status != 0 )) || ! grep -qE '^\s*TEST PASSED\s*$$' sim.log \
	   || grep -qE 'TEST FAILED|\bError\b|^\s*%?ERROR\b' sim.log || grep -qiE '\berror:|assertion\b.*\bfail|\bfailed assertion' sim.log; then \
	  grep -iE 'error|fail' sim.log | head -10; tail -5 sim.log; \
	  echo "gatesim: FAILED ($(GATESIM_DIR)/sim.log)"; exit 1; fi; \
	if [[ $$post != - ]]; then \
	  bash -c "$$post" > post.log 2>&1 || { tail -5 post.log; echo "gatesim: FAILED in the post-command"; exit 1; }; fi; \
	grep -h 'yf_gate_reset_check' sim.log || true; \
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
