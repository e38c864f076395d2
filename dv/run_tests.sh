#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : top-level tests on their seeds
# =============================================================================
# Usage: SIM="<simulator command>" dv/run_tests.sh [TEST]
# The simulator command takes -f LIST, a C file, --top, --seed and plusargs.
# TEST_OUT names the log folder (build/test/top by default),
# TEST_RUN_TIMEOUT the wall-clock limit of one run in seconds and TEST_JOBS
# the number of runs side by side (half the cores by default). A plusargs word
# RANDOM_START=MODULE is replaced by SIM_RANDOM_START_FORMAT, a printf format
# that takes the seed and the module. Results are printed in list order.

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

list=dv/tests/tests.list
known=dv/tests/known_issues.txt
out=${TEST_OUT:-build/test/top}
limit=${TEST_RUN_TIMEOUT:-600}
jobs=${TEST_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
only=${1:-}

passed=0
failed=0
known_failed=0

# -----------------------------------------------------------------------------
# Setup
# -----------------------------------------------------------------------------
if [[ -z "${SIM:-}" ]]; then
  echo "SIM is not set, so no test can run"
  echo "0 passed, 1 failed"
  exit 1
fi
if [[ ! -f $list ]]; then
  echo "$list is missing"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$out"
rm -f "$out"/*.result

known_reason() {
  [[ -f $known ]] || return 1
  awk -v name="$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' "$known"
}

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# Writes "rc seconds" to its result file, which the summary reads in list order.
run_one() {
  local name=$1 seed=$2 plusargs=$3
  local log=$out/${name}_${seed}.log
  local start rc word
  local -a args start_args
  start=$(date +%s)
  args=()
  rc=0
  for word in $plusargs; do
    if [[ $word == RANDOM_START=* ]]; then
      if [[ -z "${SIM_RANDOM_START_FORMAT:-}" ]]; then
        echo "SIM_RANDOM_START_FORMAT is not set, so $name cannot start at random" > "$log"
        rc=2
      else
        # shellcheck disable=SC2059
        read -r -a start_args <<< "$(printf -- "$SIM_RANDOM_START_FORMAT" "$seed" "${word#RANDOM_START=}")"
        args+=("${start_args[@]}")
      fi
    else
      args+=("$word")
    fi
  done

  if [[ $rc -eq 0 ]]; then
    # shellcheck disable=SC2086
    timeout "$limit" $SIM -f dv/tb/dnb_tb.f dv/model/dnb_model.c dv/model/dnb_place.c --top tb_top --seed "$seed" \
      +TEST="$name" "${args[@]}" > "$log" 2>&1
    rc=$?
  fi
  echo "$rc $(( $(date +%s) - start ))" > "$out/${name}_${seed}.result"
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
runs=()
while read -r name seeds plusargs; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -n $only && $name != "$only" ]] && continue
  for seed in ${seeds//,/ }; do
    runs+=("$name $seed $plusargs")
  done
done < "$list"

running=0
for run in "${runs[@]}"; do
  read -r name seed plusargs <<< "$run"
  run_one "$name" "$seed" "$plusargs" &
  running=$((running + 1))
  if (( running >= jobs )); then
    wait -n
    running=$((running - 1))
  fi
done
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
for run in "${runs[@]}"; do
  read -r name seed plusargs <<< "$run"
  log=$out/${name}_${seed}.log
  rc=1
  seconds=0
  if [[ -f $out/${name}_${seed}.result ]]; then
    read -r rc seconds < "$out/${name}_${seed}.result"
  fi
  if [[ $rc -eq 0 ]] && grep -qx "TEST PASSED: $name" "$log" && ! grep -q "TEST FAILED" "$log"; then
    passed=$((passed + 1))
    if reason=$(known_reason "$name"); then
      echo "$name seed $seed: passed in ${seconds} s (listed as a known issue: $reason)"
    else
      echo "$name seed $seed: passed in ${seconds} s"
    fi
  elif reason=$(known_reason "$name"); then
    known_failed=$((known_failed + 1))
    echo "$name seed $seed: FAILED in ${seconds} s, exit $rc, known issue: $reason ($log)"
  else
    failed=$((failed + 1))
    echo "$name seed $seed: FAILED in ${seconds} s, exit $rc ($log)"
    grep -m 5 -E "ERROR|Error|error|check failed|watchdog" "$log" | sed 's/^/  /'
  fi
done

if [[ ${#runs[@]} -eq 0 ]]; then
  echo "no test named ${only:-in $list}"
  failed=$((failed + 1))
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
if [[ $known_failed -gt 0 ]]; then
  echo "known issues: $known_failed runs failed"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
