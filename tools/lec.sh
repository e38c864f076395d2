#!/usr/bin/env bash
# =============================================================================
# lec.sh : equivalence of a netlist with the RTL
# =============================================================================
#
# Usage: lec.sh WORKDIR TOP FILELIST NETLIST STAGES [OPTION ..]
# An option is a macro to define or -GNAME=VALUE for a parameter of the top,
# as given to synthesis. STAGES is the stage folder that synthesis wrote for
# this netlist. Only a proof passes: a difference, no answer within the
# budget or a refused input fails.
set -euo pipefail

work=$1
top=$2
filelist=$3
netlist=$4
stages=$5
shift 5

budget=${LEC_BUDGET_S:-3600}
threads=${LEC_THREADS:-2}

fail() {
  echo "lec: $*" >&2
  exit 1
}

[[ -n ${PDK_ROOT:-} ]] || fail "PDK_ROOT is not set"
[[ -s $netlist ]] || fail "netlist $netlist is missing"
[[ -d $stages ]] || fail "stage folder $stages is missing"
command -v eqcheck > /dev/null || fail "eqcheck is not on PATH"

# The reference holds the same clock gate cells as the netlist.
ref_options=(-D DNB_CLOCK_GATE_CELLS)
for word in "$@"; do
  if [[ $word == -G* ]]; then
    ref_options+=(-G "${word#-G}")
  else
    ref_options+=(-D "$word")
  fi
done

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Functions are the same at every corner, so the typical one is read. The
# macros are those that the netlist instantiates.
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
libs=("$kit/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib")
for macro in $(grep -oh 'RM_IHPSG13_[A-Za-z0-9_]*' "$netlist" | sort -u); do
  lib=$kit/sg13g2_sram/lib/${macro}_typ_1p20V_25C.lib
  [[ -f $lib ]] || fail "no Liberty for macro $macro"
  libs+=("$lib")
done

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
# eqcheck takes no input through a link or in its own folder, so copies go
# into in/ below the folder it runs in.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" "${ref_options[@]}" \
  -o "$work/in/ref.v" --findings "$work/findings.txt" -f "$filelist" \
  > "$work/ref.log" 2>&1 || fail "the reference was not written ($work/ref.log)"
grep -q '^stop ' "$work/findings.txt" && fail "the reference was refused ($work/findings.txt)"

# Unknown values of the RTL (reads past the end of a table) may take any
# value in the netlist.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/findings.txt"; then
  golden_x=dont_care
fi

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  quoted=$(printf "'%s', " "${libs[@]}")
  echo "liberty_files: [${quoted%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  if grep -qE '^[[:space:]]*input[[:space:]]+clk;' "$work/in/net.v"; then
    echo "clock: ['clk']"
  fi
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$work/job.yaml"

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
cd "$work"
rc=0
start=$(date +%s)
eqcheck --config job.yaml > run.log 2>&1 || rc=$?
seconds=$(( $(date +%s) - start ))
tail -n 5 run.log
case $rc in
  0) echo "lec: $netlist equal to $top in $seconds s (golden_x: $golden_x)" ;;
  1) fail "not equivalent after $seconds s ($work/run.log)" ;;
  2) fail "no answer within $seconds s ($work/run.log)" ;;
  *) fail "eqcheck exit $rc after $seconds s ($work/run.log)" ;;
esac
