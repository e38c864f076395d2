# =============================================================================
# tools.mk : tool commands used by the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# Four-state by default. SIM_RANDOM_START gives registers of the named module a
# random two-state start from the seed, as $(call SIM_RANDOM_START,SEED,MODULE).
# Each run builds and simulates on one thread. With its default threads regs
# (60,000 cycles) took 17.5 s of CPU time for the same 11 to 12 s of wall
# time, and --cache kept nothing between runs, so runs side by side are the
# cheaper way to use the cores.
SIM              := poppy sim --threads 1 --build-threads 1
SIM_RANDOM_START  = --two-state=random:$(1) --two-state-module $(2)
SIM_CHECK        := poppy sim --lint-only

# Runs side by side take SIM as it is. Mutant runs also stop at the
# first failure report, because one is enough for a kill. SIM_FAILURE matches
# the reports of a failed check, assertion or $fatal during a run, and no
# build message.
SIM_SERIAL       := $(SIM)
SIM_MUTANT       := $(SIM_SERIAL) --stop-after-errors 1
SIM_FAILURE      := ^(ERROR|FATAL):

# Open simulator of the coverage builds
VERILATOR_SIM    := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                    -Wno-TIMESCALEMOD

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
LINT_VERILATOR   := verilator --lint-only -Wall
LINT_SLANG       := slang --quiet -Werror

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
# Without the chip rules and --no-latches the reader passes latches, loops and
# undriven or multiply driven nets. The clock gate wrapper holds the latch of
# its simulation model by design, so once a source declares it the check
# keeps it as a black box.
CLOCK_GATE       := dnb_clk_gate
CLOCK_GATE_FOUND := $(shell grep -lE '^[[:space:]]*module[[:space:]]+$(CLOCK_GATE)\b' rtl/*/*.v 2>/dev/null)
ELAB             := gatesyn lint --rules chip --no-latches $(if $(CLOCK_GATE_FOUND),--blackbox $(CLOCK_GATE))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYNTH_THREADS    ?= 8
SYNTH             = gatesyn tools/synth.tcl
SYNTH_SUMMARY    := tools/synth_summary.sh

# Gate-level runs take the kit's cell models without their specify blocks.
GATE_SIM_OPTIONS := -nospecify

# -----------------------------------------------------------------------------
# Layout and equivalence
# -----------------------------------------------------------------------------
# The stock OpenROAD-flow-scripts flow with laypnr in place of openroad, and
# eqcheck on the routed netlist. LEC_BUDGET_S bounds a proof in seconds.
ROUTER           := laypnr
EQUIV            := eqcheck
PNR_CORES        ?= 3
PNR_FLOW         := tools/pnr_flow.sh
LEC              := tools/lec.sh
export LEC_BUDGET_S ?= 3600
