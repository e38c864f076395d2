#!/usr/bin/env bash
# =============================================================================
# run.sh : coverage builds, runs, merge and report
# =============================================================================
# Usage: scripts/coverage/run.sh OUT_DIR
# VERILATOR_SIM gives the build command, VL_JOBS the compile jobs of a build,
# COV_JOBS the runs side by side, COV_TIMEOUT the wall-clock limit of a run,
# COV_TESTS an optional list of top-level test names to run alone and
# COV_UNITS an optional list of unit benches (all by default, "none" for none).

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1

out=${1:-build/coverage}
vl_jobs=${VL_JOBS:-8}
cov_jobs=${COV_JOBS:-$(nproc)}
limit=${COV_TIMEOUT:-1200}
cover_file=dv/checkers/dnb_cover.sv
status=0

if [[ -z "${VERILATOR_SIM:-}" ]]; then
  echo "VERILATOR_SIM is not set, so nothing can be built"
  exit 1
fi
for command in verilator_coverage python3 timeout; do
  command -v $command > /dev/null || { echo "$command is not on PATH"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out/runs" "$out/build"

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The cover checker is added to the top-level list until that list names it.
top_extra=()
grep -q "$cover_file" dv/tb/dnb_tb.f || top_extra=("$cover_file")

build_top() {
  # shellcheck disable=SC2086
  $VERILATOR_SIM --coverage-line --coverage-user dv/coverage/coverage.vlt -f dv/tb/dnb_tb.f \
    "${top_extra[@]}" \
    dv/model/dnb_model.c --top-module tb_top -CFLAGS "-I$root/dv/model" \
    -Mdir "$out/build/top" -j "$vl_jobs" > "$out/build/top.log" 2>&1
}

build_unit() {
  local name=$1
  # shellcheck disable=SC2086
  $VERILATOR_SIM --coverage-line --coverage-user dv/coverage/coverage.vlt \
    -f "dv/unit/$name/tb_$name.f" \
    +incdir+rtl/include --top-module "tb_$name" -Mdir "$out/build/$name" -j 2 \
    > "$out/build/$name.log" 2>&1
}

units=()
if [[ "${COV_UNITS:-}" != none ]]; then
  for list in dv/unit/*/tb_*.f; do
    name=$(basename "$(dirname "$list")")
    [[ -n "${COV_UNITS:-}" && " $COV_UNITS " != *" $name "* ]] && continue
    units+=("$name")
  done
fi

start=$(date +%s)
build_top &
top_pid=$!
unit_pids=()
for name in "${units[@]}"; do
  build_unit "$name" &
  unit_pids+=($!)
done

built_units=()
for i in "${!units[@]}"; do
  if wait "${unit_pids[$i]}"; then
    built_units+=("${units[$i]}")
  else
    echo "unit ${units[$i]}: does not build under Verilator, its lines count from the top level only"
    grep -m 3 "%Error" "$out/build/${units[$i]}.log" | sed 's/^/  /'
  fi
done
if ! wait "$top_pid"; then
  tail -n 30 "$out/build/top.log"
  echo "top-level testbench: build FAILED"
  exit 1
fi
echo "builds: $(( $(date +%s) - start )) s"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# One line per run: kind, name, seed, plusargs. A random start state is an
# option of the main simulator only, so such runs are skipped and listed.
runs=$out/runs.txt
: > "$runs"
skipped=0
while read -r name seeds plusargs; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -n "${COV_TESTS:-}" && " $COV_TESTS " != *" $name "* ]] && continue
  for seed in ${seeds//,/ }; do
    if [[ " $plusargs " == *" RANDOM_START="* ]]; then
      echo "$name seed $seed: skipped, it needs a random start state"
      skipped=$((skipped + 1))
      continue
    fi
    echo "top $name $seed $plusargs" >> "$runs"
  done
done < dv/tests/tests.list
for name in "${built_units[@]}"; do
  echo "unit $name 1" >> "$runs"
done

run_one() {
  local kind=$1 name=$2 seed=$3 plusargs=$4
  local id=${kind}_${name}_${seed}
  local log=$out/runs/$id.log
  local begin rc=0 ok=0
  begin=$(date +%s)
  if [[ $kind == top ]]; then
    # shellcheck disable=SC2086
    timeout "$limit" "$out/build/top/Vtb_top" +verilator+seed+"$seed" +TEST="$name" $plusargs \
      +verilator+coverage+file+"$out/runs/$id.dat" > "$log" 2>&1 || rc=$?
    (( rc == 0 )) && grep -qx "TEST PASSED: $name" "$log" && ! grep -q "TEST FAILED" "$log" && ok=1
  else
    timeout "$limit" "$out/build/$name/Vtb_$name" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/runs/$id.dat" > "$log" 2>&1 || rc=$?
    (( rc == 0 )) && grep -q 'Verilog \$finish' "$log" && ! grep -q "%Error" "$log" && ok=1
  fi
  echo "$ok $rc $(( $(date +%s) - begin ))" > "$out/runs/$id.result"
}
export -f run_one
export out limit

# Longest runs first, by their cycle budget, so that the slots stay full
sort_runs() {
  while read -r line; do
    cycles=$(grep -o '+CYCLES=[0-9]*' <<< "$line" | cut -d= -f2)
    echo "${cycles:-0} $line"
  done < "$runs" | sort -k1,1nr -s | cut -d' ' -f2-
}

start=$(date +%s)
sort_runs | tr '\n' '\0' | xargs -0 -P "$cov_jobs" -I{} bash -c 'read -r k n s p <<< "$1"; run_one "$k" "$n" "$s" "$p"' _ {}
echo "runs: $(( $(date +%s) - start )) s with $cov_jobs side by side"

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
# Only the data of passing runs is merged.
passed=0
failed=0
data=()
while read -r kind name seed _; do
  id=${kind}_${name}_${seed}
  ok=0 rc=1 seconds=0
  [[ -f $out/runs/$id.result ]] && read -r ok rc seconds < "$out/runs/$id.result"
  if (( ok == 1 )) && [[ -f $out/runs/$id.dat ]]; then
    passed=$((passed + 1))
    data+=("$out/runs/$id.dat")
    echo "$kind $name seed $seed: passed in $seconds s"
  else
    failed=$((failed + 1))
    status=1
    echo "$kind $name seed $seed: FAILED in $seconds s, exit $rc ($out/runs/$id.log)"
    grep -m 3 -E "%Error|check failed|watchdog" "$out/runs/$id.log" | sed 's/^/  /'
  fi
done < "$runs"
(( skipped == 0 )) || echo "skipped: $skipped runs that need a random start state"
echo "runs: $passed passed, $failed failed"
if (( passed == 0 )); then
  echo "no coverage data"
  exit 1
fi

# -----------------------------------------------------------------------------
# Merge, annotate and report
# -----------------------------------------------------------------------------
verilator_coverage -write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1 \
  && verilator_coverage -write-info "$out/merged.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 \
  && verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
       >> "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "merge FAILED"; exit 1; }

python3 scripts/coverage/report.py --data "$out/merged.dat" --uncovered "$out/uncovered.txt" \
  --sources rtl/dnb_acl.f --exclusions dv/coverage/exclusions.txt \
  --cover-points dv/coverage/cover_points.txt --limit 90 || status=1

exit $status
