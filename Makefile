# =============================================================================
# Makefile : lint, tests, elaboration, synthesis and mutants
# =============================================================================

include tools/tools.mk

SHELL        := bash
.SHELLFLAGS  := -euo pipefail -c
.DEFAULT_GOAL := help

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
TOP          := dnb_acl_top
FILELIST     := rtl/dnb_acl.f
WAIVERS      := rtl/lint/waivers.vlt
SDC          := syn/dnb_acl.sdc
BUILD        ?= build

# The synthesis build maps the RAM wrappers to the kit's SRAM macros, whose
# simulation models stand in for them in the lint of that build.
SRAM_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MACROS    := $(sort $(shell grep -oh 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/common/*.v))
SRAM_MODELS    := $(foreach macro,$(SRAM_MACROS),-v $(SRAM_MODEL_DIR)/$(macro).v) \
                  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                  -v $(SRAM_MODEL_DIR)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
SEED          ?= 1
TEST_TIMEOUT  ?= 600
SUITE_TIMEOUT ?= 3600
TEST_JOBS     ?= $(shell n=$$(nproc); echo $$(( n / 2 > 0 ? n / 2 : 1 )))
UNIT_LISTS   := $(sort $(wildcard dv/unit/*/tb_*.f))
UNIT_BENCHES := $(patsubst dv/unit/%/,%,$(dir $(UNIT_LISTS)))

# Units whose mutants run in CI, because their own tests pass on the
# unmodified tree.
MUTANT_UNITS ?= kb re ta pr as ss ms hu ue hc sc rs

export SIM
export SIM_FAILURE
export TEST_JOBS
export SIM_RANDOM_START_FORMAT := $(call SIM_RANDOM_START,%s,%s)

.PHONY: help lint lint-synth lint-verilator lint-slang lint-macros-verilator lint-macros-slang sram-models test test-unit test-top test-one test-long test-vl coverage \
        $(addprefix unit-,$(UNIT_BENCHES)) elab synth synth-unit build-check mutants mutants-all formal check-tools clean \
        pnr pnr-synth pnr-layout pnr-check lec gls place-model

help:
	@echo "Targets:"
	@echo "  lint         lint the whole block ($(FILELIST)) with both linters"
	@echo "  lint-synth   the same for the synthesis build with the SRAM macros (needs PDK_ROOT)"
	@echo "  test         unit testbenches under dv/unit and the top-level tests"
	@echo "  test-one     one test, TEST=unit/NAME or a top-level test name"
	@echo "  test-long    the full lengths of runs that CI takes shorter (TEST=NAME for one)"
	@echo "  test-vl      the top-level tests in the coverage builds (TEST=NAME for one)"
	@echo "  coverage     line, branch and cover point coverage under Verilator"
	@echo "  elab         elaboration check: no latch, loop, undriven or multiply driven net"
	@echo "  synth        lint-synth, then full-size synthesis and timing at the slow corner"
	@echo "  synth-unit   the same for one unit alone, UNIT_TOP=MODULE UNIT_LIST=FILE.f"
	@echo "  pnr          unit by unit synthesis, layout, report check and lec ($(PNR_ROWS) rows per bank)"
	@echo "  lec          equivalence of the routed netlist of PNR_UNIT with its RTL"
	@echo "  gls          gate-level tests of the netlist at that size from unknown state"
	@echo "  mutants      mutants of the units in MUTANT_UNITS ($(or $(MUTANT_UNITS),none))"
	@echo "  mutants-all  every mutant of the table"
	@echo "  formal       proofs of the table invariants at 8 entries, and their assertions in simulation"
	@echo "  place-model  self-checks of the placement model, then its sweep of placement policies"
	@echo "  clean        remove $(BUILD)"
	@echo "Outputs go under $(BUILD)/."

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

# The synthesis build, which needs the kit, is linted before synthesis.
lint-synth: lint-macros-verilator lint-macros-slang

lint-verilator:
	$(LINT_VERILATOR) --top-module $(TOP) $(WAIVERS) -f $(FILELIST)

lint-slang:
	$(LINT_SLANG) --top $(TOP) -f $(FILELIST)

lint-macros-verilator: sram-models
	$(LINT_VERILATOR) -DDNB_SRAM_MACROS --top-module $(TOP) $(WAIVERS) -f $(FILELIST) $(SRAM_MODELS)

lint-macros-slang: sram-models
	$(LINT_SLANG) -DDNB_SRAM_MACROS --top $(TOP) -f $(FILELIST) $(SRAM_MODELS)

sram-models:
	@[[ -n "$(PDK_ROOT)" && -n "$(SRAM_MACROS)" ]] || { echo "PDK_ROOT or the macro names are missing"; exit 1; }
	@for model in $(filter-out -v,$(SRAM_MODELS)); do \
	  [[ -f $$model ]] || { echo "missing macro model $$model"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# The unit benches run TEST_JOBS at a time, before the top-level runs.
test:
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) test-unit
	@$(MAKE) --no-print-directory test-top

test-unit: $(addprefix unit-,$(UNIT_BENCHES))
	@[[ -n "$(UNIT_BENCHES)" ]] || { echo "no unit testbench under dv/unit"; exit 1; }

$(addprefix unit-,$(UNIT_BENCHES)): unit-%:
	@mkdir -p $(BUILD)/test/unit
	@echo "unit $*: running"
	@rc=0; TIMEFORMAT='%U %S'; \
	{ time timeout $(TEST_TIMEOUT) $(SIM) -f dv/unit/$*/tb_$*.f +incdir+rtl/include \
	    --top tb_$* --seed $(SEED) > $(BUILD)/test/unit/$*.log 2>&1 || rc=$$?; } 2> $(BUILD)/test/unit/$*.cpu; \
	cpu=$$(awk 'NF == 2 { printf "%.0f", $$1 + $$2 }' $(BUILD)/test/unit/$*.cpu); \
	if (( rc == 0 )); then \
	  echo "unit $*: passed ($${cpu:-0} s CPU)"; \
	elif (( rc == 124 || rc == 137 )); then \
	  tail -n 20 $(BUILD)/test/unit/$*.log; echo "unit $*: TIMED OUT after $(TEST_TIMEOUT) s"; exit 1; \
	else \
	  tail -n 20 $(BUILD)/test/unit/$*.log; echo "unit $*: FAILED"; exit 1; \
	fi

# The closing line of the suite is "N passed, N failed". Runs that failed
# as dv/tests/known_issues.txt lists them are counted apart above it, and a
# listed run that passed is counted as failed. A missing closing line, a
# failed test or a suite that ran nothing fails the target.
test-top:
	@mkdir -p $(BUILD)/test
	@[[ -x dv/run_tests.sh ]] || { echo "dv/run_tests.sh is missing"; exit 1; }
	@rc=0; TEST_OUT=$(BUILD)/test/top timeout $(SUITE_TIMEOUT) dv/run_tests.sh \
	  > $(BUILD)/test/top.log 2>&1 || rc=$$?; \
	cat $(BUILD)/test/top.log; \
	last=$$(grep -v '^[[:space:]]*$$' $(BUILD)/test/top.log | tail -n 1); \
	if [[ ! $$last =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$$ ]]; then \
	  echo "top-level tests: no closing line"; exit 1; \
	fi; \
	passed=$${BASH_REMATCH[1]}; failed=$${BASH_REMATCH[2]}; \
	known=$$(sed -n 's/^known issues: \([0-9][0-9]*\) runs failed as listed$$/\1/p' $(BUILD)/test/top.log); \
	if (( rc != 0 || failed != 0 || passed + $${known:-0} == 0 )); then \
	  echo "top-level tests: FAILED (exit $$rc)"; exit 1; \
	fi; \
	echo "top-level tests: $$passed passed, $${known:-0} known issues failed"

# One test passes only if every run of it passes, known issue or not.
test-one:
	@[[ -n "$(TEST)" ]] || { echo "give TEST=unit/NAME or a top-level test name"; exit 1; }
	@if [[ "$(TEST)" == unit/* ]]; then \
	  $(MAKE) --no-print-directory unit-$(patsubst unit/%,%,$(TEST)); \
	else \
	  mkdir -p $(BUILD)/test; \
	  rc=0; TEST_OUT=$(BUILD)/test/top timeout $(SUITE_TIMEOUT) dv/run_tests.sh $(TEST) \
	    > $(BUILD)/test/$(TEST).log 2>&1 || rc=$$?; \
	  cat $(BUILD)/test/$(TEST).log; \
	  last=$$(grep -v '^[[:space:]]*$$' $(BUILD)/test/$(TEST).log | tail -n 1); \
	  [[ $$last =~ ^([0-9]+)\ passed,\ 0\ failed$$ ]] && (( rc == 0 && BASH_REMATCH[1] > 0 )) && \
	    ! grep -q '^known issues: ' $(BUILD)/test/$(TEST).log || { echo "$(TEST): FAILED"; exit 1; }; \
	fi

# The full lengths of the runs that CI takes shorter, the "#long" rows of
# the list, all of them or TEST=NAME alone. Failures of listed known issues
# are counted apart, as in test-top.
test-long:
	@mkdir -p $(BUILD)/test
	@rc=0; TEST_LONG=1 TEST_OUT=$(BUILD)/test/long timeout $(SUITE_TIMEOUT) dv/run_tests.sh $(TEST) \
	  > $(BUILD)/test/long.log 2>&1 || rc=$$?; \
	cat $(BUILD)/test/long.log; \
	last=$$(grep -v '^[[:space:]]*$$' $(BUILD)/test/long.log | tail -n 1); \
	if [[ ! $$last =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$$ ]]; then \
	  echo "long runs: no closing line"; exit 1; \
	fi; \
	passed=$${BASH_REMATCH[1]}; failed=$${BASH_REMATCH[2]}; \
	known=$$(sed -n 's/^known issues: \([0-9][0-9]*\) runs failed as listed$$/\1/p' $(BUILD)/test/long.log); \
	if (( rc != 0 || failed != 0 || passed + $${known:-0} == 0 )); then \
	  echo "long runs: FAILED (exit $$rc)"; exit 1; \
	fi; \
	echo "long runs: $$passed passed, $${known:-0} known issues failed"

# -----------------------------------------------------------------------------
# Line, branch and cover point coverage
# -----------------------------------------------------------------------------
# The top-level testbench is built once with the test groups of the selected
# runs (COV_BUILDS shares of them, one by default), beside the unit benches,
# and each run runs on the build of its group. Fails below the
# specification's 90% of lines or of branches, on a missed cover point of the
# test plan, or on any failed build or run, unless the miss is listed in
# dv/coverage/known_misses.txt with its figure and reason. A run that fails
# as its row of dv/tests/known_issues.txt gives is reported and not merged.
# test-vl runs the tests of tests.list on TEST_VL_BUILDS shares of every
# group without the figures (TEST=NAME for one test), reusing the builds of
# its last run that were made by the same command.
#
# The runs are those of COV_RUNS, a file of test names, seeds and plusargs
# that replace those of tests.list (doc/verification.rst, section 5.2).
# COV_RUNS= (empty) runs every run of tests.list but those that need a random
# start state.
#
# A build holds one core for its front end and VL_JOBS for its compiler, of
# COV_JOBS in all. The C++ of a unit bench is compiled as VL_GROUPS files,
# and that of a top-level build file by file. Each step of a build waits for
# COV_BUILD_MEM GB of free memory, and COV_LOCK names a lock file held while
# any top-level build runs.
COV_BUILD      := $(BUILD)/coverage
COV_BUILDS     ?= 1
TEST_VL_BUILDS ?= 4
COV_BUILD_JOBS ?= 2
COV_JOBS       ?= $(shell nproc)
COV_TIMEOUT    ?= 1800
COV_RUNS       ?= dv/coverage/runs.txt
VL_JOBS        ?= 2
VL_GROUPS      ?= 4
COV_BUILD_MEM  ?= 0

# Unit benches of the coverage target. unit/sc times its full-size array
# pass, which had not ended after 25 minutes of processor time in the open
# simulator, and unit/ue is not built (dv/coverage/unit_builds.txt). The
# benches expand, pr, rulechk, secded and ta reached no line, branch or cover
# point that the other runs missed. The figures and the required cover
# points are reached without errq, hc, rebacking, rs, srscrub and uesvc, so
# their builds are saved (doc/verification.rst, section 5.4).
COV_UNITS      ?= ring rtab

# The C++ of the unit benches is compiled without optimization. At the
# default of -Os the compiler had not finished a top-level share after 17
# minutes of CPU time. The fast C++ of a top-level build is compiled at
# VL_TOP_OPT, except its files of test coroutines, because a run at -O0 took
# 7.6 times the processor time of the same run at -O1.
VL_OPT         := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
VL_TOP_OPT     ?= -O1
COV_ENV         = VERILATOR_SIM="$(VERILATOR_SIM) $(VL_OPT)" VL_JOBS=$(VL_JOBS) VL_GROUPS=$(VL_GROUPS) \
                  VL_TOP_OPT=$(VL_TOP_OPT) \
                  COV_BUILDS=$(COV_BUILDS) COV_BUILD_MEM=$(COV_BUILD_MEM) \
                  COV_BUILD_JOBS=$(COV_BUILD_JOBS) COV_JOBS=$(COV_JOBS) COV_TIMEOUT=$(COV_TIMEOUT)

coverage:
	@$(COV_ENV) COV_RUNS="$(COV_RUNS)" COV_UNITS="$(COV_UNITS)" scripts/coverage/run.py $(COV_BUILD)

test-vl:
	@$(COV_ENV) COV_BUILDS=$(TEST_VL_BUILDS) COV_RUNS= COV_CHECK=0 COV_UNITS=none COV_KEEP=1 COV_TESTS="$(TEST)" scripts/coverage/run.py $(COV_BUILD)

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	$(ELAB) --top $(TOP) -f $(FILELIST)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The SRAM wrapper maps to the kit's macros only under DNB_SRAM_MACROS.
synth: lint-synth
	@rm -rf $(BUILD)/synth
	@mkdir -p $(BUILD)/synth
	$(SYNTH) $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth $(SYNTH_THREADS) DNB_SRAM_MACROS \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -n 30 $(BUILD)/synth/synth.log; exit 1; }
	$(SYNTH_SUMMARY) $(BUILD)/synth $(BUILD)/synth/synth.log

# One unit alone at full size, UNIT_TOP from the file list UNIT_LIST, with the
# block's port budget at each of its ports.
UNIT_SDC     := syn/dnb_unit.sdc

synth-unit:
	@[[ -n "$(UNIT_TOP)" && -f "$(UNIT_LIST)" ]] || { echo "give UNIT_TOP=MODULE UNIT_LIST=FILE.f"; exit 1; }
	@rm -rf $(BUILD)/synth-unit/$(UNIT_TOP)
	@mkdir -p $(BUILD)/synth-unit/$(UNIT_TOP)
	$(SYNTH) $(UNIT_TOP) $(UNIT_LIST) $(UNIT_SDC) $(BUILD)/synth-unit/$(UNIT_TOP) $(SYNTH_THREADS) \
	  DNB_SRAM_MACROS > $(BUILD)/synth-unit/$(UNIT_TOP)/synth.log 2>&1 || \
	  { tail -n 30 $(BUILD)/synth-unit/$(UNIT_TOP)/synth.log; exit 1; }
	$(SYNTH_SUMMARY) $(BUILD)/synth-unit/$(UNIT_TOP) $(BUILD)/synth-unit/$(UNIT_TOP)/synth.log

# -----------------------------------------------------------------------------
# Layout, equivalence and gate-level simulation at the reduced size
# -----------------------------------------------------------------------------
# The full array is about 3 million cells, and at 8 rows per bank the units
# outside the array still hold most of the 435,430 cells of the block, so the
# layout takes the block unit by unit. Every unit of the top level is laid out
# on its own, from pnr/config.mk and the unit constraints, and the units with a
# ROWS parameter are built with PNR_ROWS rows per bank. PNR_UNIT names one
# unit for the single steps. Without it, pnr-synth builds the whole block at
# PNR_ROWS for the gate-level tests.
PNR_ROWS       ?= 2
PNR_ROWS_UNITS := dnb_ta_array dnb_pr_resolver dnb_sc_scrub dnb_ms_sched dnb_ue_engine
PNR_UNITS      ?= dnb_top_arb dnb_hu_regs dnb_hc_counters dnb_as_store dnb_pr_resolver \
                  dnb_ms_sched dnb_ss_store dnb_ue_rtab dnb_sc_scrub dnb_sc_errq dnb_kb_builder \
                  dnb_hu_ring dnb_ue_engine dnb_rs_seq dnb_ta_array dnb_re_encoder
PNR_UNIT       ?=
RTL_SOURCES    := $(wildcard rtl/*/*.v rtl/include/*.vh rtl/*.f rtl/*/*.f)

ifeq ($(PNR_UNIT),)
  PNR_TOP     := $(TOP)
  PNR_SDC     := $(SDC)
  PNR_BUILD   := $(BUILD)/pnr/$(TOP)_rows$(PNR_ROWS)
  PNR_OPTIONS := DNB_SRAM_MACROS -GROWS=$(PNR_ROWS)
else
  PNR_TOP     := $(PNR_UNIT)
  PNR_SDC     := $(UNIT_SDC)
  PNR_SIZED   := $(filter $(PNR_UNIT),$(PNR_ROWS_UNITS))
  PNR_BUILD   := $(BUILD)/pnr/$(PNR_UNIT)$(if $(PNR_SIZED),_rows$(PNR_ROWS))
  PNR_OPTIONS := DNB_SRAM_MACROS $(if $(PNR_SIZED),-GROWS=$(PNR_ROWS))
endif
PNR_SYNTH      := $(PNR_BUILD)/synth
PNR_NETLIST    := $(PNR_SYNTH)/$(PNR_TOP).v
PNR_FLOW_DIR   := $(PNR_BUILD)/flow
PNR_RESULTS    := $(PNR_FLOW_DIR)/results/ihp-sg13g2/$(PNR_TOP)/base
GLS_NETLIST    := $(BUILD)/pnr/$(TOP)_rows$(PNR_ROWS)/synth/$(TOP).v

CELL_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_MODELS    := $(CELL_MODEL_DIR)/sg13g2_stdcell.v $(CELL_MODEL_DIR)/sg13g2_udp.v $(SRAM_MODELS)
GATE_TESTS     ?= reset_known gate_ipv4
GATE_PLUSARGS  ?= +KEYS=600 +CYCLES=200000
GATE_SEED      ?= 1

# Every unit runs its four steps in turn, also under make -j, and a unit that
# fails does not stop the next one.
pnr:
	@failed=(); \
	for unit in $(PNR_UNITS); do \
	  echo "== $$unit"; \
	  for step in pnr-synth pnr-layout pnr-check lec; do \
	    $(MAKE) --no-print-directory PNR_UNIT=$$unit $$step || { failed+=("$$unit ($$step)"); break; }; \
	  done; \
	done; \
	(( $${#failed[@]} == 0 )) || { printf 'pnr: failed %s\n' "$${failed[@]}"; exit 1; }; \
	echo "pnr: every unit passed"

pnr-synth: $(PNR_NETLIST)

$(PNR_NETLIST): $(RTL_SOURCES) $(PNR_SDC) tools/synth.tcl
	@rm -rf $(PNR_SYNTH)
	@mkdir -p $(PNR_SYNTH)
	$(SYNTH) $(PNR_TOP) $(FILELIST) $(PNR_SDC) $(PNR_SYNTH) $(SYNTH_THREADS) $(PNR_OPTIONS) -stages \
	  > $(PNR_SYNTH)/synth.log 2>&1 || { tail -n 30 $(PNR_SYNTH)/synth.log; rm -f $@; exit 1; }
	@rc=0; $(SYNTH_SUMMARY) $(PNR_SYNTH) $(PNR_SYNTH)/synth.log || rc=$$?; \
	if (( rc == 3 )) && [[ -n "$(PNR_UNIT)" ]]; then \
	  echo "the estimate misses the clock, and the layout's own timing decides"; \
	elif (( rc != 0 )); then \
	  rm -f $@; exit 1; \
	fi

# PNR_RESUME=1 carries on a run that stopped, from its last finished stage.
pnr-layout: $(PNR_NETLIST)
	@[[ -n "$(PNR_UNIT)" ]] || { echo "layout is by unit: give PNR_UNIT=MODULE, or run make pnr"; exit 1; }
	@$(if $(PNR_RESUME),,rm -rf $(PNR_FLOW_DIR) $(PNR_BUILD)/flow.log)
	@mkdir -p $(PNR_BUILD)
	@echo "layout of $(PNR_NETLIST) with $(PNR_CORES) cores, log in $(PNR_BUILD)/flow.log"
	@start=$$(date +%s); \
	$(PNR_FLOW) pnr/config.mk $(PNR_FLOW_DIR) $(PNR_NETLIST) $(PNR_TOP) $(PNR_SDC) $(PNR_CORES) \
	  $(if $(PNR_RESUME),resume) >> $(PNR_BUILD)/flow.log 2>&1 || \
	  { tail -n 40 $(PNR_BUILD)/flow.log; echo "layout: FAILED"; exit 1; }; \
	echo "layout: finished in $$(( $$(date +%s) - start )) s"

pnr-check:
	pnr/check.sh $(PNR_FLOW_DIR) $(PNR_TOP) $(PNR_BUILD)/summary.txt

# The routed netlist of a unit against its RTL at the same size. LEC_NETLIST
# can name another netlist of that unit, such as the synthesized one.
LEC_NETLIST ?= $(PNR_RESULTS)/6_final.v

lec:
	$(LEC) $(PNR_BUILD)/lec $(PNR_TOP) $(FILELIST) $(LEC_NETLIST) $(PNR_SYNTH)/stages $(PNR_OPTIONS)

# The synthesized netlist of the whole block in the testbench, from unknown
# state, with the kit's cell and SRAM models and without their timing
gls: sram-models
	@$(MAKE) --no-print-directory PNR_UNIT= pnr-synth
	@mkdir -p $(BUILD)/pnr/gls_rows$(PNR_ROWS)
	@failed=0; \
	for test in $(GATE_TESTS); do \
	  log=$(BUILD)/pnr/gls_rows$(PNR_ROWS)/$$test.log; rc=0; start=$$(date +%s); \
	  timeout $(TEST_TIMEOUT) $(SIM) $(GATE_SIM_OPTIONS) -f dv/tb/dnb_tb_gate.f +define+DNB_TB_ROWS=$(PNR_ROWS) \
	    $(GLS_NETLIST) $(GATE_MODELS) dv/model/dnb_model.c dv/model/dnb_place.c --top tb_top --seed $(GATE_SEED) \
	    +TEST=$$test $(GATE_PLUSARGS) > $$log 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if (( rc == 0 )) && grep -qx "TEST PASSED: $$test" $$log && ! grep -q "TEST FAILED" $$log; then \
	    echo "$$test on the netlist: passed in $$seconds s"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "$$test on the netlist: FAILED in $$seconds s, exit $$rc ($$log)"; \
	    grep -m 5 -E "ERROR|Error|error|check failed|watchdog" $$log | sed 's/^/  /' || true; \
	  fi; \
	done; \
	(( failed == 0 ))

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# The whole block must compile for a mutant to count.
build-check:
	$(SIM_CHECK) -f $(FILELIST) --top $(TOP)

MUTANT_ENV = SIM="$(SIM_MUTANT)" SIM_FAILURE='$(SIM_FAILURE)'

mutants:
	@[[ -n "$(MUTANT_UNITS)" ]] || { echo "no unit is enabled for mutants"; exit 1; }
	$(MUTANT_ENV) scripts/mutants/run.sh $(BUILD)/mutants $(MUTANT_UNITS)

mutants-all:
	$(MUTANT_ENV) scripts/mutants/run.sh $(BUILD)/mutants all

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# The tasks of formal/dnb_fv.sby at 8 entries and 8-bit fields, then the same
# properties as concurrent assertions in the simulator under random commands.
# A task counts only when it ends in PASS, so a time-out, an undecided
# induction or a bound not reached fails the target. The placement tasks at
# 16 cycles run here. The table tasks at the depth of two commands with moves
# (table_order, table_count, place_order, place_count) and the cover
# place_reach do not finish within the CI budget, so they run only by name
# (FORMAL_TASKS=place_order).
#
# Every task and every simulation seed is one job, and FORMAL_JOBS of them run
# at once, one a core. The tasks are listed longest first, so that the
# shorter tasks and the seeds fill the other cores while the longest runs.
FORMAL_TASKS   ?= place_order_short place_count_short slot_bmc free_prove grant_prove
# FORMAL_PARTS names the tasks of formal/dnb_fv_parts.sby, the proofs by
# parts. The unbounded decision proofs (decide_prove, decide_pair,
# decide_single, decide_window) did not finish, so they run only by name,
# and CI runs the decision properties for 25 cycles (decide_short).
FORMAL_PARTS   ?= exec_prove count_prove decide_short
FORMAL_SEEDS   ?= 1 2 3 4 5
FORMAL_CYCLES  ?= 50000
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS    ?= $(shell nproc)
FORMAL_DIR     := $(abspath $(BUILD))/formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; \
	run_task() { \
	  local task=$$1 log=$(FORMAL_DIR)/$$1.log start seconds cpu rc=0; \
	  start=$$(date +%s); \
	  (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$task $$2 $$task) \
	    > $$log 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if (( rc == 0 )) && grep -q 'DONE (PASS, rc=0)' $$log; then \
	    cpu=$$(sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\)).*/\1/p' $$log | tail -n 1); \
	    echo "$$task: passed in $$seconds s, $${cpu:-?} s of processor time" > $$log.result; \
	  else \
	    { echo "$$task: FAILED in $$seconds s, exit $$rc ($$log)"; \
	      grep -E 'summary:|DONE' $$log | tail -n 6 | sed 's/^/  /' || true; } > $$log.result; \
	  fi; \
	}; \
	run_seed() { \
	  local seed=$$1 log=$(FORMAL_DIR)/sim_$$1.log rc=0; \
	  timeout $(TEST_TIMEOUT) $(SIM_SERIAL) -f formal/dnb_fv.f formal/tb_fv.sv --top tb_fv --seed $$seed \
	    +CYCLES=$(FORMAL_CYCLES) > $$log 2>&1 || rc=$$?; \
	  if (( rc == 0 )) && grep -q '^binding' $$log && grep -q '^placement' $$log && \
	      grep -q '^decision' $$log && grep -q '^execution' $$log; then \
	    { echo "simulation seed $$seed: passed"; \
	      grep -A1 -E '^(binding|placement)' $$log | sed 's/^/  /'; \
	      grep -E '^(decision|execution)' $$log | sed 's/^/  /'; } > $$log.result; \
	  else \
	    { echo "simulation seed $$seed: FAILED, exit $$rc ($$log)"; \
	      grep -m 5 -E 'ERROR|Error|error' $$log | sed 's/^/  /' || true; } > $$log.result; \
	  fi; \
	}; \
	results=(); \
	for task in $(FORMAL_TASKS) $(FORMAL_PARTS); do results+=($(FORMAL_DIR)/$$task.log.result); done; \
	for seed in $(FORMAL_SEEDS); do results+=($(FORMAL_DIR)/sim_$$seed.log.result); done; \
	rm -f "$${results[@]}"; \
	for job in $(addprefix task:,$(addsuffix :dnb_fv.sby,$(FORMAL_TASKS)) $(addsuffix :dnb_fv_parts.sby,$(FORMAL_PARTS))) \
	    $(addprefix seed:,$(FORMAL_SEEDS)); do \
	  while (( $$(jobs -rp | wc -l) >= $(FORMAL_JOBS) )); do wait -n || true; done; \
	  if [[ $$job == task:* ]]; then \
	    job=$${job#task:}; run_task $${job%%:*} $${job#*:} & \
	  else \
	    run_seed $${job#seed:} & \
	  fi; \
	done; \
	wait; \
	for result in "$${results[@]}"; do \
	  if [[ -f $$result ]]; then cat $$result; else echo "$$(basename $$result .log.result): FAILED, no result"; fi; \
	  grep -q -E '^[^ ]*: passed|^simulation seed [0-9]+: passed' $$result 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	(( failed == 0 ))

# -----------------------------------------------------------------------------
# Placement model sweep
# -----------------------------------------------------------------------------
# The placement model built alone, with its self-checks and a sweep of the
# placement policies over the traffic, re-encode, fill and move-limit loads.
PLACE_DIR    := $(BUILD)/place
PLACE_CFLAGS := -std=c99 -Wall -Wextra -Werror -O2 -DDNB_PLACE_STANDALONE \
                -Idv/model -Idv/model/standalone
PLACE_ARGS   ?=

place-model:
	@mkdir -p $(PLACE_DIR)
	$(CC) $(PLACE_CFLAGS) dv/model/dnb_place_sweep.c dv/model/dnb_place.c -o $(PLACE_DIR)/dnb_place_sweep
	$(PLACE_DIR)/dnb_place_sweep $(PLACE_ARGS) | tee $(PLACE_DIR)/sweep.txt

# Every command that CI uses must be on PATH.
check-tools:
	@for command in $(firstword $(LINT_VERILATOR)) $(firstword $(LINT_SLANG)) \
	    $(firstword $(SIM)) $(firstword $(ELAB)) yosys sby yosys-abc yices-smt2 bitwuzla; do \
	  command -v $$command > /dev/null || { echo "$$command is not on PATH"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
