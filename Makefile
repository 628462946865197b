# =============================================================================
# Makefile : lint, tests, elaboration, mutants and proofs
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := check

BUILD := build

# =============================================================================
# Design
# =============================================================================
TOP      ?= yf_top
FILELIST ?= rtl/yf_top.f
WAIVERS  ?= rtl/lint/yf_top.vlt

# built units that yf_top does not instantiate yet, as top:list
LINT_UNITS ?=

# the companion top of two instances, and its list against the port list of
# yf_top for the Verilator run
PAIR_TOP       ?= yf_gang_pair
PAIR_FILELIST  ?= rtl/yf_gang_pair.f
PAIR_LINT_LIST ?= rtl/lint/yf_gang_pair.f

# =============================================================================
# Test options
# =============================================================================
JOBS      ?= $(shell nproc)
SIM       ?=
ONLY      ?=
TEST_ARGS ?=
MUTANT_ARGS ?=

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gatesim.mk

# =============================================================================
# Verilator simulation builds
# =============================================================================
# Options of the Verilator builds of make test SIM=verilator, which one build
# of a testbench serves for every test and seed. Long functions are split,
# because the compile time grows much faster than the length of a function.
# YF_VERILATOR_FLAGS_<testbench> adds options for one testbench. The engines
# are hierarchical blocks (dv/tb/yf_sim.vlt) only in the testbenches of the
# decoder and the top, because a unit testbench that reads a parameter inside
# its engine cannot be built with them.
# VERILATOR_MAKE adds variables to the make of a build, for example
# VERILATOR_MAKE=OPT_FAST=-O1 for the optimisation of the C++ compile.
VERILATOR_JOBS ?= $(JOBS)
VERILATOR_MAKE ?=
VERILATOR_HIER := --hierarchical {root}/dv/tb/yf_sim.vlt

export YF_VERILATOR_FLAGS               := --output-split-cfuncs 1000
export YF_VERILATOR_FLAGS_tb_top        := $(VERILATOR_HIER)
export YF_VERILATOR_FLAGS_tb_yf_brd_dec := $(VERILATOR_HIER)
export YF_VERILATOR_JOBS                := $(VERILATOR_JOBS)
export YF_VERILATOR_MAKE                := $(VERILATOR_MAKE)

.PHONY: check lint test regress coverage test-sim elab mutants formal schedule ber ber-window synth clean

# =============================================================================
# Full check
# =============================================================================
# The targets run in lanes, each lane one target after another, and the lanes
# side by side. On 6 cores or more every target has a lane of its own, apart
# from the mutants, which follow make test-sim. On fewer cores two lanes keep
# both cores busy without five targets holding memory at once, and each lane
# ends with a target that runs on every core. Every target gets JOBS, which
# is the number of cores found. Each target writes its own log under
# build/check/, which is printed whole once all have ended, so that their
# output never interleaves. The first seeds of make test are split between
# make coverage, which runs most top-level tests in the Verilator coverage
# build, and make test-sim, which runs the rest in the simulator.
# The mutants are not run when make test-sim fails, and that counts as a
# failure of the mutants. They take the first seeds as passed on the
# unchanged copy, because make test-sim has just passed every test that a
# mutant row names, unless ONLY selected some tests. The tests leave 6 GB
# free while they start runs, and the mutants start runs without looking at
# memory, so they wait for the lint to end. On many cores the lint runs
# ahead of make test-sim in its lane, because Verilator lint of the top
# grows to about 5 GB and was killed for memory beside simulator runs of up
# to 4.9 GB and the coverage build.
CHECK_WIDE        := $(shell (( $(JOBS) >= 6 )) && echo yes)
ifeq ($(CHECK_WIDE),yes)
CHECK_LANES       ?= lint,test-sim,mutants coverage elab formal schedule
else
CHECK_LANES       ?= test-sim,mutants lint,schedule,elab,formal,coverage
endif
comma             := ,
CHECK_ORDER       := lint test-sim coverage elab mutants formal schedule
CHECK_DIR         := $(BUILD)/check
CHECK_TEST_ARGS   ?= --memory-headroom-gb 6
# On many cores the mutants take half of them, because each simulator run
# holds up to 4 GB beside the coverage build. On two lanes they take every
# core, since the other lane runs one target at a time.
CHECK_MUTANT_JOBS ?= $(if $(CHECK_WIDE),$(shell echo $$(( ($(JOBS) + 1) / 2 ))),$(JOBS))
CHECK_MUTANT_ARGS ?= $(if $(ONLY),,--tested) -j $(CHECK_MUTANT_JOBS)
DRY_RUN           := $(findstring n,$(firstword -$(MAKEFLAGS)))

ifneq ($(sort $(CHECK_ORDER)),$(sort $(subst $(comma), ,$(CHECK_LANES))))
$(error CHECK_LANES must hold each of $(CHECK_ORDER) once)
endif

# A dry run (make -n check) lists the commands of each target in turn.
ifneq ($(DRY_RUN),)
check:
	@echo "check: lanes $(CHECK_LANES) on $(JOBS) cores, logs in $(CHECK_DIR)/"
	@for target in $(CHECK_ORDER); do \
	  echo "==== make $$target"; $(MAKE) --no-print-directory $$target; done
else
check:
	@mkdir -p $(CHECK_DIR); rm -f $(CHECK_DIR)/*.log $(CHECK_DIR)/*.status; \
	run_target() { \
	  local target=$$1 start=$$SECONDS result=PASS; \
	  $(MAKE) --no-print-directory $$target TEST_ARGS="$(TEST_ARGS) $(CHECK_TEST_ARGS)" \
	    MUTANT_ARGS="$(MUTANT_ARGS) $(CHECK_MUTANT_ARGS)" > $(CHECK_DIR)/$$target.log 2>&1 \
	    || result=FAIL; \
	  echo "$$result $$((SECONDS - start))" > $(CHECK_DIR)/$$target.status; \
	  echo "check: $$target $$result after $$((SECONDS - start)) s"; \
	}; \
	run_lane() { \
	  for target in $${1//,/ }; do \
	    if [[ $$target == mutants ]]; then \
	      while [[ ! -f $(CHECK_DIR)/test-sim.status || ! -f $(CHECK_DIR)/lint.status ]]; do \
	        sleep 10; done; \
	      if [[ $$(cut -d' ' -f1 $(CHECK_DIR)/test-sim.status) != PASS ]]; then \
	        echo "not run because make test-sim failed" > $(CHECK_DIR)/$$target.log; \
	        echo "FAIL 0" > $(CHECK_DIR)/$$target.status; \
	        echo "check: $$target FAIL, not run because make test-sim failed"; \
	        continue; \
	      fi; \
	    fi; \
	    run_target $$target; \
	  done; \
	}; \
	echo "check: lanes $(CHECK_LANES) on $(JOBS) cores"; \
	started=$$SECONDS; \
	for lane in $(CHECK_LANES); do run_lane $$lane & done; \
	wait; \
	failed=0; \
	for target in $(CHECK_ORDER); do \
	  echo; echo "==== make $$target ($(CHECK_DIR)/$$target.log)"; \
	  cat $(CHECK_DIR)/$$target.log 2> /dev/null || echo "no log"; \
	done; \
	echo; echo "==== summary"; \
	for target in $(CHECK_ORDER); do \
	  read -r result seconds < $(CHECK_DIR)/$$target.status 2> /dev/null || result=FAIL seconds=-; \
	  printf '%-5s %-10s %6s s\n' $$result $$target $$seconds; \
	  [[ $$result == PASS ]] || failed=$$((failed + 1)); \
	done; \
	echo "check: $$failed of $(words $(CHECK_ORDER)) targets failed, wall time $$((SECONDS - started)) s"; \
	(( failed == 0 ))
endif

# =============================================================================
# Lint
# =============================================================================
# The Verilator and slang runs of the top and of each unit run side by side,
# each into its own log, and the logs are printed in turn once all have ended.
# The pair top is read whole by slang and against the port list of yf_top by
# Verilator, which does not fit two whole instances in memory.
lint:
	@for tool in verilator slang; do \
	  command -v $$tool > /dev/null || { echo "lint: $$tool not found"; exit 1; }; done
	@for file in $(FILELIST) $(WAIVERS) $(PAIR_FILELIST) $(PAIR_LINT_LIST); do \
	  test -f $$file || { echo "lint: missing $$file"; exit 1; }; done
	@mkdir -p $(BUILD)/lint; rm -f $(BUILD)/lint/*.log; pids=(); names=(); \
	start() { local name=$$1; shift; echo "lint: $$*"; \
	  "$$@" > $(BUILD)/lint/$$name.log 2>&1 & pids+=($$!); names+=($$name); }; \
	start verilator verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -F $(FILELIST); \
	start slang slang --top $(TOP) -Werror -F $(FILELIST); \
	start $(PAIR_TOP).verilator verilator --lint-only -Wall --top-module $(PAIR_TOP) $(WAIVERS) \
	  -F $(PAIR_LINT_LIST); \
	start $(PAIR_TOP).slang slang --top $(PAIR_TOP) -Werror -F $(PAIR_FILELIST); \
	for unit in $(LINT_UNITS); do \
	  top=$${unit%%:*}; list=$${unit#*:}; \
	  start $$top.verilator verilator --lint-only -Wall --top-module $$top $(WAIVERS) \
	    -F rtl/pkg/yf_pkg.f -F $$list; \
	  start $$top.slang slang --top $$top -Werror -F rtl/pkg/yf_pkg.f -F $$list; \
	done; \
	failed=0; \
	for index in "$${!pids[@]}"; do \
	  result=PASS; wait $${pids[$$index]} || { result=FAIL; failed=$$((failed + 1)); }; \
	  echo "==== $${names[$$index]} $$result"; cat $(BUILD)/lint/$${names[$$index]}.log; \
	done; \
	(( failed == 0 )) || { echo "lint: $$failed of $${#pids[@]} runs failed"; exit 1; }
	@echo "lint: $(TOP) $(PAIR_TOP) $(foreach unit,$(LINT_UNITS),$(firstword $(subst :, ,$(unit)))) clean"

# =============================================================================
# Simulation tests
# =============================================================================
# make test runs the first seed of every test outside dv/tests/*.regress.list,
# and make regress runs every seed of every test (dv/tests/README.rst).
RUN_TESTS = python3 scripts/run_tests.py -j $(JOBS) $(if $(SIM),--sim $(SIM)) \
  $(addprefix --only ,$(ONLY))

test:
	$(RUN_TESTS) --first-seed $(TEST_ARGS)

regress:
	$(RUN_TESTS) --regress $(TEST_ARGS)

# =============================================================================
# Coverage
# =============================================================================
# make coverage runs the first seeds of the tests of tb_top in one Verilator
# build with line coverage and the cover points of dv/tb/yf_cover.sv, and
# make test-sim runs the first seeds of every other test in the simulator.
# Tests of tb_top stay in the simulator that need four states
# (FOUR_STATE_TESTS) or a random start (random-init), and so do the tests
# named by the mutant rows, because make mutants takes their first seeds as
# passed there (dv/tests/README.rst section 4). The tests of resets of one
# cycle (RESET_PULSE_TESTS) stay there too, because the assertion faults that
# they catch in the simulator passed in Verilator. The coverage of the Verilator
# runs is merged, and yf_top must reach COVERAGE_MIN percent of its lines and
# of its branches. A missing or unread figure fails.
COVERAGE_DIR     := $(BUILD)/coverage
COVERAGE_MIN     := 90
COVERAGE_SCOPE   := tb_top.u_dut
COVERAGE_FLAGS   := --coverage-line --coverage-user
FOUR_STATE_TESTS := reset_rst_n stc_reset_rst_n stc_rx_clean
RESET_PULSE_TESTS := reset_pulse_counts reset_pulse_gang
COVERAGE_ARGS     = --verilator-top tb_top \
  $(addprefix --keep-in-simulator ,$(FOUR_STATE_TESTS) $(RESET_PULSE_TESTS)) \
  --keep-tests-of dv/mutants/mutants.csv

test-sim:
	$(RUN_TESTS) --first-seed --part simulator $(COVERAGE_ARGS) $(TEST_ARGS)

coverage: export YF_VERILATOR_FLAGS := $(YF_VERILATOR_FLAGS) $(COVERAGE_FLAGS)
coverage:
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@mkdir -p $(COVERAGE_DIR); tests=PASS; \
	$(RUN_TESTS) --first-seed --part verilator $(COVERAGE_ARGS) --coverage-dir $(COVERAGE_DIR)/runs \
	  $(TEST_ARGS) || tests=FAIL; \
	echo "$$tests" > $(COVERAGE_DIR)/tests.status
	@shopt -s nullglob; runs=($(COVERAGE_DIR)/runs/*.dat); \
	(( $${#runs[@]} )) || { echo "coverage: FAILED, no coverage data"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat "$${runs[@]}"; \
	verilator_coverage --report summary,hier $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/report.txt; \
	echo "coverage: $${#runs[@]} runs merged into $(COVERAGE_DIR)/merged.dat"
	@awk -v scope=$(COVERAGE_SCOPE) -v min=$(COVERAGE_MIN) ' \
	  /^Hierarchy Coverage Summary/ { hier = 1; next } \
	  /^[^ ]/ { hier = 0 } \
	  hier && /^  [^ ]/ { here = ($$1 == scope) } \
	  hier && here && ($$1 == "line" || $$1 == "branch") && $$NF ~ /^\([0-9]+\/[0-9]+\)$$/ { \
	    split($$NF, count, /[()\/]/); hit[$$1] = count[2]; all[$$1] = count[3] } \
	  END { failed = 0; \
	    split("line branch", kinds, " "); \
	    for (i = 1; i <= 2; i++) { kind = kinds[i]; \
	      if (!(kind in all) || all[kind] == 0) { \
	        printf "coverage: FAILED, no %s figure of %s\n", kind, scope; failed = 1; continue } \
	      share = 100 * hit[kind] / all[kind]; \
	      printf "coverage: %s %-6s %5.1f %% (%d/%d), at least %d %%\n", scope, kind, share, \
	        hit[kind], all[kind], min; \
	      if (share < min) failed = 1 } \
	    if (failed) print "coverage: FAILED"; exit failed }' $(COVERAGE_DIR)/report.txt
	@[[ $$(cat $(COVERAGE_DIR)/tests.status) == PASS ]] || { echo "coverage: FAILED, a test failed"; exit 1; }

# =============================================================================
# Mutants
# =============================================================================
mutants:
	python3 scripts/mutants.py run -j $(JOBS) $(MUTANT_ARGS)

# =============================================================================
# Window schedule
# =============================================================================
# Checks the banking and beat schedules of doc/braided_window.rst and
# doc/staircase_window.rst for bank conflicts, visibility and ring reuse, and
# that planted schedule faults are caught.
schedule:
	python3 dv/model/yf_win_check.py --self-test
	python3 dv/model/yf_stc_win_check.py --self-test

# =============================================================================
# Fixed-point loss
# =============================================================================
# Post-FEC BER of the bit-exact and floating-point decoder models against
# Es/N0, on the idealised schedule and on the exact window schedule. Each
# exits with 1 when the fixed-point model needs more than 0.2 dB over the
# floating-point model at a BER of 1e-4. Not part of make check.
ber:
	python3 dv/model/yf_ber.py $(BER_ARGS)

ber-window:
	python3 dv/model/yf_ber_window.py $(BER_ARGS)

# Post-FEC BER of the 800G pair with the secondary's line 1 dB worse, against
# each instance alone on its line, and the share of every component on each
# line. Fixed point on the exact window schedule, two workers by default.
.PHONY: ber-gang
ber-gang:
	python3 dv/model/yf_ber_gang.py $(BER_ARGS)

# Post-FEC BER of the staircase mode against Es/N0, with the inner Chase
# decoder and the window model. BER_ARGS=--quick takes a few minutes.
.PHONY: ber-stc
ber-stc:
	python3 dv/model/yf_ber_stc.py $(BER_ARGS)

# =============================================================================
# Formal proofs
# =============================================================================
# Every task of every proof runs as a job of its own, up to JOBS at once, and
# must end with PASS. Each task has a work folder of its own, because the
# tasks of one file that share a prefix also share one status database, and
# a task that starts with -f can remove it under another. The longest proofs (FORMAL_FIRST) start first, so that
# the short ones fill the other jobs beside them. A tree without proofs is an
# error.
FORMAL_FIRST := stc_win brd_win_rings gang_rx bch_t2_stall

formal:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@shopt -s nullglob; files=(); \
	for file in $(foreach proof,$(FORMAL_FIRST),formal/$(proof)/*.sby) formal/*/*.sby; do \
	  [[ " $${files[*]} " == *" $$file "* ]] || files+=("$$file"); \
	done; \
	if (( $${#files[@]} == 0 )); then echo "formal: FAILED, no proofs found"; exit 1; fi; \
	mkdir -p $(BUILD)/formal; jobs=(); \
	for file in "$${files[@]}"; do \
	  name=$$(basename $$(dirname $$file))_$$(basename $$file .sby); \
	  rm -rf $(BUILD)/formal/$$name $(BUILD)/formal/$${name}_*; \
	  tasks=$$(cd $$(dirname $$file) && sby --dumptasks $$(basename $$file)); \
	  if [[ -z $$tasks ]]; then jobs+=("$$file:"); fi; \
	  for task in $$tasks; do jobs+=("$$file:$$task"); done; \
	done; \
	prove() { \
	  local file=$${1%%:*} task=$${1#*:} name log; \
	  name=$$(basename $$(dirname $$file))_$$(basename $$file .sby); \
	  log=$(BUILD)/formal/$$name$${task:+_$$task}.log; \
	  if (cd $$(dirname $$file) && TMPDIR=/tmp sby -f -d $(CURDIR)/$(BUILD)/formal/$$name$${task:+_$$task} \
	        $$(basename $$file) $$task) > $$log 2>&1 \
	     && grep -q 'DONE (PASS' $$log && ! grep -E 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' $$log; then \
	    echo "PASS" > $$log.status; \
	  else \
	    echo "FAIL" > $$log.status; \
	  fi; \
	}; \
	for job in "$${jobs[@]}"; do \
	  while (( $$(jobs -rp | wc -l) >= $(JOBS) )); do wait -n || true; done; \
	  echo "formal: $${job%:}"; prove "$$job" & \
	done; \
	wait; failed=0; \
	for job in "$${jobs[@]}"; do \
	  file=$${job%%:*} task=$${job#*:}; \
	  log=$(BUILD)/formal/$$(basename $$(dirname $$file))_$$(basename $$file .sby)$${task:+_$$task}.log; \
	  if [[ $$(cat $$log.status 2> /dev/null) == PASS ]]; then \
	    echo "PASS  $${job%:}  $$(grep -o 'Elapsed clock time.*' $$log | tail -1)"; \
	  else \
	    tail -20 $$log; echo "FAIL  $${job%:} ($$log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$(( $${#jobs[@]} - failed )) passed, $$failed failed"; \
	(( failed == 0 ))

clean:
	rm -rf $(BUILD)
