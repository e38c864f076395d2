# =============================================================================
# tools.mk : tool commands used by the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# Four-state by default. SIM_RANDOM_START gives registers of the named module a
# random two-state start from the seed, as $(call SIM_RANDOM_START,SEED,MODULE).
SIM              := poppy sim
SIM_RANDOM_START  = --two-state=random:$(1) --two-state-module $(2)
SIM_CHECK        := poppy sim --lint-only

# Open simulator of the coverage builds, one executable per share of the tests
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
# undriven or multiply driven nets.
ELAB             := gatesyn lint --rules chip --no-latches

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYNTH_THREADS    ?= 8
SYNTH             = gatesyn tools/synth.tcl
SYNTH_SUMMARY    := tools/synth_summary.sh

# -----------------------------------------------------------------------------
# Layout and equivalence
# -----------------------------------------------------------------------------
ROUTER           := laypnr
EQUIV            := eqcheck
