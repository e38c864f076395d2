#!/usr/bin/env bash
# =============================================================================
# pnr_flow.sh : layout of a netlist under the stock flow
# =============================================================================
#
# Usage: pnr_flow.sh CONFIG WORKDIR NETLIST CORES
# Runs OpenROAD-flow-scripts from floorplan to the merged GDS with laypnr in
# place of openroad, in one make call so that no stage runs twice.
set -euo pipefail

config=$(realpath "$1")
work=$2
netlist=$(realpath "$3")
cores=$4

fail() {
  echo "pnr flow: $*" >&2
  exit 1
}

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not hold the flow"
[[ -n ${PDK_ROOT:-} ]] || fail "PDK_ROOT is not set"
router=$(command -v laypnr) || fail "laypnr is not on PATH"
[[ -s $netlist ]] || fail "netlist $netlist is missing"

mkdir -p "$work"
work=$(realpath "$work")
cd "$work"

# abc inside the flow hangs on a long TMPDIR.
export TMPDIR=/tmp

make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" \
  WORK_HOME="$work" \
  OPENROAD_EXE="$router" \
  NUM_CORES="$cores" \
  DNB_PNR_NETLIST="$netlist" \
  finish
