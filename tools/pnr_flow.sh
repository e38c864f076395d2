#!/usr/bin/env bash
# =============================================================================
# pnr_flow.sh : layout of a netlist under the stock flow
# =============================================================================
#
# Usage: pnr_flow.sh CONFIG WORKDIR NETLIST TOP SDC CORES [resume]
# Runs OpenROAD-flow-scripts from floorplan to the merged GDS with laypnr in
# place of openroad, in one make call so that no stage runs twice. With
# resume, a run that stopped carries on from its last finished stage.
set -euo pipefail

config=$(realpath "$1")
work=$2
netlist=$(realpath "$3")
top=$4
sdc=$(realpath "$5")
cores=$6
resume=${7:-}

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

# The flow's synthesis step copies the netlist anew, which makes every later
# stage look out of date. A resumed run therefore tells make to take the copy
# and its constraints as they are.
keep=()
if [[ $resume == resume ]]; then
  results=$work/results/ihp-sg13g2/$top/base
  [[ -s $results/1_2_yosys.v && -s $results/1_2_yosys.sdc ]] || fail "no earlier run to resume in $work"
  keep=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
fi

make -f "$FLOW_HOME/Makefile" "${keep[@]}" \
  DESIGN_CONFIG="$config" \
  WORK_HOME="$work" \
  OPENROAD_EXE="$router" \
  NUM_CORES="$cores" \
  DNB_PNR_NETLIST="$netlist" \
  DNB_PNR_TOP="$top" \
  DNB_PNR_SDC="$sdc" \
  finish
