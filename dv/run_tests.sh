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
#
# A failed run counts as its known issue only if it ended normally with the
# testbench's closing line and every failure report (lines that match
# SIM_FAILURE) contains the expected failure of its row in known_issues.txt.
# A listed run that passes fails the suite, so that the list is corrected.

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

failure_lines=${SIM_FAILURE:-}

passed=0
failed=0
known_failed=0
listed_passed=0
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

# -----------------------------------------------------------------------------
# Known issues
# -----------------------------------------------------------------------------
# A row reads "test seed plusargs /pattern/ reason". The plusargs column is
# "-" or words that must all be among the run's plusargs, and a "/" in the
# pattern is written "\/".
known_tests=()
known_seeds=()
known_keys=()
known_patterns=()
known_reasons=()
known_where=()

read_known() {
  local text number=0 pattern
  local row='^([^[:space:]]+)[[:space:]]+([0-9]+)[[:space:]]+([^[:space:]]+)[[:space:]]+/((\\.|[^/\\])*)/[[:space:]]+(.*[^[:space:]])[[:space:]]*$'
  [[ -f $known ]] || return 0
  while IFS= read -r text || [[ -n $text ]]; do
    number=$((number + 1))
    [[ $text =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ ! $text =~ $row ]]; then
      echo "$known:$number: needs a test, a seed, plusargs or -, a /pattern/ and a reason"
      return 1
    fi
    pattern=${BASH_REMATCH[4]//\\\//\/}
    known_tests+=("${BASH_REMATCH[1]}")
    known_seeds+=("${BASH_REMATCH[2]}")
    known_keys+=("${BASH_REMATCH[3]}")
    known_reasons+=("${BASH_REMATCH[6]}")
    known_patterns+=("$pattern")
    known_where+=("$known:$number")
    [[ "" =~ $pattern ]]
    if [[ $? -eq 2 ]]; then
      echo "$known:$number: the pattern is not a valid extended regular expression"
      return 1
    fi
  done < "$known"
}

# Whether a row's plusargs words are all among those of a run
key_matches() {
  local key=$1 plusargs=" $2 " word
  [[ $key == - ]] && return 0
  for word in ${key//,/ }; do
    [[ $plusargs == *" $word "* ]] || return 1
  done
}

# Index of the row that lists a run, if any
known_row() {
  local name=$1 seed=$2 plusargs=$3 index
  for index in "${!known_tests[@]}"; do
    if [[ ${known_tests[index]} == "$name" && ${known_seeds[index]} == "$seed" ]] &&
        key_matches "${known_keys[index]}" "$plusargs"; then
      echo "$index"
      return 0
    fi
  done
  return 1
}

# Why a failed run is not its listed failure, or nothing if it is. Only exit
# codes 0 and 1 end a run normally, since 124 and 137 are the wall-clock
# limit and higher ones a signal.
known_mismatch() {
  local index=$1 name=$2 rc=$3 log=$4 text bad=0 total=0
  if [[ -z $failure_lines ]]; then
    echo "SIM_FAILURE is not set, so the failure reports cannot be read"
  elif [[ $rc -ne 0 && $rc -ne 1 ]]; then
    echo "the run did not end normally (exit $rc)"
  elif ! grep -Eq "^TEST FAILED: $name \([0-9]+ errors\)$" "$log"; then
    echo "the testbench's closing line is missing"
  elif ! grep -Eq "$failure_lines" "$log"; then
    echo "the log holds no failure report"
  else
    while IFS= read -r text; do
      total=$((total + 1))
      [[ $text =~ ${known_patterns[index]} ]] || bad=$((bad + 1))
    done < <(grep -E "$failure_lines" "$log")
    (( bad == 0 )) || echo "$bad of $total failure reports are not the expected failure"
  fi
}

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# Writes "rc seconds cpu" to its result file, which the summary reads in list
# order. The CPU time is user and system time of the simulator and its children.
run_one() {
  local name=$1 seed=$2 id=$3 plusargs=$4
  local log=$out/$id.log
  local cpu_file=$out/$id.cpu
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
  echo "$rc $(( $(date +%s) - start )) ${cpu:-0}" > "$out/$id.result"
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A test and seed on two rows (a "#long" row of another length) gets the line
# number in its log name, so that the two logs stay apart.
runs=()
every_run=()
declare -A taken
number=0
while read -r name seeds plusargs; do
  number=$((number + 1))
  row_long=0
  if [[ $name == "#long" ]]; then
    row_long=1
    read -r name seeds plusargs <<< "$seeds $plusargs"
  fi
  [[ -z $name || $name == \#* ]] && continue
  plusargs=${plusargs%%#*}
  for seed in ${seeds//,/ }; do
    every_run+=("$name $seed $plusargs")
    [[ $row_long == "$long" ]] || continue
    [[ -n $only && $name != "$only" ]] && continue
    id=${name}_${seed}
    [[ -n ${taken[$id]:-} ]] && id=${id}_line${number}
    taken[$id]=1
    runs+=("$name $seed $id $plusargs")
  done
done < "$list"

# Every row of the known issues must name exactly one run of the list
if ! read_known; then
  echo "0 passed, 1 failed"
  exit 1
fi
list_error=0
for index in "${!known_tests[@]}"; do
  matches=0
  for run in "${every_run[@]}"; do
    read -r name seed plusargs <<< "$run"
    if [[ $name == "${known_tests[index]}" && $seed == "${known_seeds[index]}" ]] &&
        key_matches "${known_keys[index]}" "$plusargs"; then
      matches=$((matches + 1))
    fi
  done
  if (( matches == 0 )); then
    echo "${known_where[index]}: ${known_tests[index]} seed ${known_seeds[index]} is no run of $list"
    list_error=1
  elif (( matches > 1 )); then
    echo "${known_where[index]}: ${known_tests[index]} seed ${known_seeds[index]} names $matches runs of $list, give plusargs that tell them apart"
    list_error=1
  fi
done
if (( list_error )); then
  echo "0 passed, 1 failed"
  exit 1
fi

running=0
for run in "${runs[@]}"; do
  read -r name seed id plusargs <<< "$run"
  run_one "$name" "$seed" "$id" "$plusargs" &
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
  read -r name seed id plusargs <<< "$run"
  log=$out/$id.log
  rc=1
  seconds=0
  cpu=0
  if [[ -f $out/$id.result ]]; then
    read -r rc seconds cpu < "$out/$id.result"
  fi
  cpu_total=$(( cpu_total + ${cpu:-0} ))
  took="in ${seconds} s (${cpu:-0} s CPU)"
  row=$(known_row "$name" "$seed" "$plusargs") || row=

  if [[ $rc -eq 0 ]] && grep -qx "TEST PASSED: $name" "$log" && ! grep -q "TEST FAILED" "$log"; then
    if [[ -n $row ]]; then
      listed_passed=$((listed_passed + 1))
      failed=$((failed + 1))
      echo "$name seed $seed: passed $took"
      echo "listed but passed: $name seed $seed — correct $known (${known_where[row]})"
    else
      passed=$((passed + 1))
      echo "$name seed $seed: passed $took"
    fi
    continue
  fi

  if [[ -n $row ]]; then
    why=$(known_mismatch "$row" "$name" "$rc" "$log")
    if [[ -z $why ]]; then
      known_failed=$((known_failed + 1))
      echo "$name seed $seed: FAILED $took, exit $rc, known issue: ${known_reasons[row]} ($log)"
      continue
    fi
    failed=$((failed + 1))
    echo "$name seed $seed: FAILED $took, exit $rc, listed in ${known_where[row]} but $why ($log)"
    if [[ -n $failure_lines ]]; then
      grep -E "$failure_lines" "$log" | while IFS= read -r text; do
        [[ $text =~ ${known_patterns[row]} ]] || echo "$text"
      done | head -n 5 | sed 's/^/  /'
    fi
    continue
  fi

  failed=$((failed + 1))
  echo "$name seed $seed: FAILED $took, exit $rc ($log)"
  grep -m 5 -E "${failure_lines:-ERROR|Error|error|check failed|watchdog}" "$log" | sed 's/^/  /'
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
  echo "known issues: $known_failed runs failed as listed"
fi
if [[ $listed_passed -gt 0 ]]; then
  echo "listed but passed: $listed_passed runs, counted as failed"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
