#!/usr/bin/env bash
# =============================================================================
# prove.sh : prove a surviving mutant equivalent to its module
# =============================================================================
#
# Usage: scripts/mutants/prove.sh ID MODULE [FILE..]
# Builds the module from the tree and from a copy with mutant ID applied, and
# proves the two equal with Yosys's equivalence passes (registers matched by
# name, induction over them). Extra files give the submodules. Exit 0 only on
# a full proof.
set -euo pipefail

id=${1:?usage: prove.sh ID MODULE [FILE..]}
module=${2:?usage: prove.sh ID MODULE [FILE..]}
shift 2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
work=${PROOF_DIR:-$root/build/mutants/proofs}/$id

IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n ${file:-} ]] || { echo "no mutant $id" >&2; exit 1; }

rm -rf "$work"
mkdir -p "$work"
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
