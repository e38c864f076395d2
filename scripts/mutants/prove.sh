#!/usr/bin/env bash
# =============================================================================
# prove.sh : prove a surviving mutant equivalent to its module
# =============================================================================
#
# Usage: scripts/mutants/prove.sh [-m MITER] ID MODULE [FILE..]
# Builds the module from the tree and from a copy with mutant ID applied, and
# proves the two equal with Yosys's equivalence passes (registers matched by
# name, induction over them). Extra files give the submodules. Exit 0 only on
# a full proof.
#
# With -m, the two copies are named MODULE_gold and MODULE_gate and the miter
# file's module of the same base name compares them with its own assertions,
# proved unbounded by SymbiYosys (abc pdr). Its covers must all be reached too.
# A Yosys script beside the miter with the same base name and .ys ending is
# run on each copy before it is flattened, for example to cut out a RAM. A
# file with the same base name and .engine ending replaces abc pdr by its
# first line (a SymbiYosys engine) and sets the prove depth from its second,
# for a miter whose invariant is k-inductive but slow for pdr. PROOF_TIMEOUT
# bounds a proof in seconds of wall time (1800 by default), which allows for
# the other mutant runs beside it on a shared host.
set -euo pipefail

usage="usage: prove.sh [-m MITER] ID MODULE [FILE..]"
miter=""
if [[ ${1:-} == -m ]]; then
  miter=${2:?$usage}
  shift 2
fi
id=${1:?$usage}
module=${2:?$usage}
shift 2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
work=${PROOF_DIR:-$root/build/mutants/proofs}/$id

IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n ${file:-} ]] || { echo "no mutant $id" >&2; exit 1; }

rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd)
cp "$root/$file" "$work/gold.v"
awk -v at="$line" -v old="$old" -v new="$new" '
  { body = $0; p = index(body, "//"); if (p) body = substr(body, 1, p - 1)
    gsub(/\t/, " ", body); sub(/^[ ]+/, "", body); sub(/[ ]+$/, "", body) }
  NR == at + 0 && body == old { lead = $0; sub(/[^ \t].*$/, "", lead); print lead new; found = 1; next }
  { print }
  END { exit !found }' "$work/gold.v" > "$work/gate.v" || { echo "line of $id not found" >&2; exit 1; }

others=""
for extra in "$@"; do
  others="$others $root/$extra"
done

if [[ -n $miter ]]; then
  top=$(basename "$miter" .sv)
  # Commands for each copy before it is flattened, from MITER.ys if present
  prepare=""
  if [[ -f $root/${miter%.sv}.ys ]]; then
    prepare=$'\n'$(cat "$root/${miter%.sv}.ys")
  fi
  engine="abc pdr"
  prove_depth=""
  if [[ -f $root/${miter%.sv}.engine ]]; then
    { read -r engine; read -r prove_depth; } < "$root/${miter%.sv}.engine"
    [[ -n $engine && $prove_depth =~ ^[0-9]+$ ]] || { echo "bad ${miter%.sv}.engine" >&2; exit 1; }
    prove_depth=$'\n'"prove: depth $prove_depth"
  fi
  names=""
  files=""
  for extra in "$@"; do
    names="$names $(basename "$extra")"
    files="$files"$'\n'"$root/$extra"
  done

  cat > "$work/$top.sby" <<SCRIPT
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24$prove_depth
timeout ${PROOF_TIMEOUT:-1800}

[engines]
prove: $engine
cover: smtbmc yices

[script]
read_verilog -I$root/rtl/include gold.v$names$prepare
prep -flatten -top $module
rename $module ${module}_gold
design -stash gold
read_verilog -I$root/rtl/include gate.v$names$prepare
prep -flatten -top $module
rename $module ${module}_gate
design -stash gate
design -copy-from gold -as ${module}_gold ${module}_gold
design -copy-from gate -as ${module}_gate ${module}_gate
read_verilog -formal -I$root/rtl/include $top.sv
prep -top $top

[files]
$work/gold.v
$work/gate.v
$root/$miter$files
SCRIPT

  if (cd "$work" && sby -f "$top.sby") > "$work/prove.log" 2>&1; then
    echo "$id: proved equivalent in $module by $top ($engine, unbounded)"
  else
    echo "$id: not proved (see ${work#"$root"/}/prove.log)"
    exit 1
  fi
  exit 0
fi

cat > "$work/prove.ys" <<SCRIPT
read_verilog -I$root/rtl/include $work/gold.v $others
prep -flatten -top $module
async2sync
rename $module gold
design -stash gold
read_verilog -I$root/rtl/include $work/gate.v $others
prep -flatten -top $module
async2sync
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
SCRIPT

if yosys -q -l "$work/prove.log" "$work/prove.ys" > /dev/null 2>&1; then
  echo "$id: proved equivalent in $module"
else
  echo "$id: not proved (see ${work#"$root"/}/prove.log)"
  exit 1
fi
