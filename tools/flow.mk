# =============================================================================
# flow.mk : simulator and synthesis lint settings of the flow
# =============================================================================

# =============================================================================
# Simulation
# =============================================================================
# Templates for scripts/run_tests.py, which fills in the fields per test and
# seed. The compile-only pass runs only after a run that failed without its
# pass line, to tell a build error from a failing test. A run ends at its
# 20th error, because an assertion that fails in every cycle otherwise writes
# a log of a gigabyte and takes minutes.
SIM_TOOL := poppy

YF_SIM_BUILD       := $(SIM_TOOL) sim -f {files} --top {top} --lint-only
YF_SIM_RUN         := $(SIM_TOOL) sim -f {files} --top {top} --seed {seed} --threads 1 \
                      --stop-after-errors 20 {plusargs}
YF_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {dut}

export YF_SIM_BUILD YF_SIM_RUN YF_SIM_RANDOM_INIT

# =============================================================================
# Elaboration check
# =============================================================================
# Latches, combinational loops and undriven or multiply driven nets are
# refused. The clock gate is a black box because its model holds a latch, and
# so are the RAM macros, whose models are for simulation. The clock gate cell
# of the library is declared for the check from its pins.
ELAB_TOOL  := gatesyn
ELAB_TOP   ?= yf_top
ELAB_FILES ?= rtl/yf_top.f
ELAB_PAIR_TOP   ?= yf_gang_pair
ELAB_PAIR_FILES ?= rtl/yf_gang_pair.f
ELAB_DIR   := build/elab
ELAB_BOXES  = yf_clk_gate $(SYNTH_MACROS)
ELAB_CELLS  = $(ELAB_DIR)/cells.sv

.PHONY: elab
elab:
	@command -v $(ELAB_TOOL) > /dev/null || { echo "elab: $(ELAB_TOOL) not found"; exit 1; }
	@test -f $(ELAB_FILES) || { echo "elab: missing $(ELAB_FILES)"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@echo 'module ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK); endmodule' \
	  > $(ELAB_CELLS)
	$(ELAB_TOOL) lint --top $(ELAB_TOP) --rules chip --no-latches \
	  --ours $(ELAB_CELLS) --empty-blackboxes $(addprefix --blackbox ,$(ELAB_BOXES)) \
	  -F $(ELAB_FILES) > $(ELAB_DIR)/lint.log 2>&1 \
	  || { cat $(ELAB_DIR)/lint.log; echo "elab: FAILED ($(ELAB_DIR)/lint.log)"; exit 1; }
	@grep -E '^Warning' $(ELAB_DIR)/lint.log || true
	@if grep -E '^ERROR' $(ELAB_DIR)/lint.log; then \
	  echo "elab: FAILED ($(ELAB_DIR)/lint.log)"; exit 1; fi
	@echo "elab: $(ELAB_TOP) passed ($(ELAB_DIR)/lint.log)"
	$(ELAB_TOOL) lint --top $(ELAB_PAIR_TOP) --rules chip --no-latches \
	  --ours $(ELAB_CELLS) --empty-blackboxes --blackbox $(ELAB_TOP) $(addprefix --blackbox ,$(ELAB_BOXES)) \
	  -F $(ELAB_PAIR_FILES) > $(ELAB_DIR)/pair.log 2>&1 \
	  || { cat $(ELAB_DIR)/pair.log; echo "elab: FAILED ($(ELAB_DIR)/pair.log)"; exit 1; }
	@grep -E '^Warning' $(ELAB_DIR)/pair.log || true
	@if grep -E '^ERROR' $(ELAB_DIR)/pair.log; then \
	  echo "elab: FAILED ($(ELAB_DIR)/pair.log)"; exit 1; fi
	@echo "elab: $(ELAB_PAIR_TOP) with $(ELAB_TOP) as a box passed ($(ELAB_DIR)/pair.log)"
