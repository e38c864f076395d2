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
#
# Rows that begin with "#long" are the full lengths of runs that CI takes
# shorter, and run only with TEST_LONG=1, which runs nothing else. Text after
# a "#" that follows the plusargs is the row's reason. Runs start in list
# order, so the list keeps its longest runs first.

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

list=dv/tests/tests.list
known=dv/tests/known_issues.txt
out=${TEST_OUT:-build/test/top}
limit=${TEST_RUN_TIMEOUT:-600}
jobs=${TEST_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
long=${TEST_LONG:-0}
only=${1:-}

passed=0
failed=0
known_failed=0
cpu_total=0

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
# Writes "rc seconds cpu" to its result file, which the summary reads in list
# order. The CPU time is user and system time of the simulator and its children.
run_one() {
  local name=$1 seed=$2 plusargs=$3
  local log=$out/${name}_${seed}.log
  local cpu_file=$out/${name}_${seed}.cpu
  local start rc word cpu TIMEFORMAT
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

  cpu=0
  if [[ $rc -eq 0 ]]; then
    TIMEFORMAT='%U %S'
    # shellcheck disable=SC2086
    { time timeout "$limit" $SIM -f dv/tb/dnb_tb.f dv/model/dnb_model.c dv/model/dnb_place.c --top tb_top \
        --seed "$seed" +TEST="$name" "${args[@]}" > "$log" 2>&1; } 2> "$cpu_file"
    rc=$?
    cpu=$(awk 'NF == 2 { printf "%.0f", $1 + $2 }' "$cpu_file")
  fi
  echo "$rc $(( $(date +%s) - start )) ${cpu:-0}" > "$out/${name}_${seed}.result"
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
runs=()
while read -r name seeds plusargs; do
  if [[ $long == 1 ]]; then
    [[ $name == "#long" ]] || continue
    read -r name seeds plusargs <<< "$seeds $plusargs"
  fi
  [[ -z $name || $name == \#* ]] && continue
  [[ -n $only && $name != "$only" ]] && continue
  plusargs=${plusargs%%#*}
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
  cpu=0
  if [[ -f $out/${name}_${seed}.result ]]; then
    read -r rc seconds cpu < "$out/${name}_${seed}.result"
  fi
  cpu_total=$(( cpu_total + ${cpu:-0} ))
  took="in ${seconds} s (${cpu:-0} s CPU)"
  if [[ $rc -eq 0 ]] && grep -qx "TEST PASSED: $name" "$log" && ! grep -q "TEST FAILED" "$log"; then
    passed=$((passed + 1))
    if reason=$(known_reason "$name"); then
      echo "$name seed $seed: passed $took (listed as a known issue: $reason)"
    else
      echo "$name seed $seed: passed $took"
    fi
  elif reason=$(known_reason "$name"); then
    known_failed=$((known_failed + 1))
    echo "$name seed $seed: FAILED $took, exit $rc, known issue: $reason ($log)"
  else
    failed=$((failed + 1))
    echo "$name seed $seed: FAILED $took, exit $rc ($log)"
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
echo "CPU time of the runs: ${cpu_total} s"
if [[ $known_failed -gt 0 ]]; then
  echo "known issues: $known_failed runs failed"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
