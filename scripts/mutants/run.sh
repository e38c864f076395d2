#!/usr/bin/env bash
# =============================================================================
# run.sh : run the mutant table against copies of the tree
# =============================================================================
#
# Usage: scripts/mutants/run.sh OUTDIR all|UNIT..
# Each mutant is applied to its own copy of the tracked files under OUTDIR and
# its test is run there through the Makefile. The product tree is only read.
set -euo pipefail

outdir=${1:?usage: run.sh OUTDIR all|UNIT..}
shift
(( $# > 0 )) || { echo "usage: run.sh OUTDIR all|UNIT.." >&2; exit 1; }
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
waivers=$here/waivers.tsv
jobs=${MUTANT_JOBS:-$(nproc)}

# The mutants run side by side, so each test runs on one core
export TEST_JOBS=1
max_waived=2

mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)
rm -rf "$outdir/base" "$outdir/work" "$outdir/results.tsv"
mkdir -p "$outdir/work"

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
units=" $* "
mapfile -t rows < <(awk -F'\t' -v units="$units" '
  /^#/ || $1 == "id" { next }
  units == " all " || index(units, " " $2 " ") { print }' "$table")
(( ${#rows[@]} > 0 )) || { echo "no mutant rows for: $*" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Copy of the tree
# -----------------------------------------------------------------------------
mkdir -p "$outdir/base"
(cd "$root" && git ls-files -z --cached --others --exclude-standard | tar --null -T - -cf -) | tar -xf - -C "$outdir/base"

# Each top-level test keeps only the first seed of its first line in the
# copy's list, with that line's plusargs, so a mutant runs once against its
# own test. Every copy below is made from this one.
list=$outdir/base/dv/tests/tests.list
awk '/^#/ || NF == 0 { print; next }
     !($1 in seen) { seen[$1] = 1; split($2, seeds, ","); $2 = seeds[1]; print }' \
  "$list" > "$list.one" && mv "$list.one" "$list"

# -----------------------------------------------------------------------------
# Baselines
# -----------------------------------------------------------------------------
# Every test named by a selected row must pass on the unmodified copy, on the
# same seed, and its time there, twenty times over and at least five minutes,
# sets the wall-clock limit of its mutants, because they run side by side and
# a mutant that fails every lookup runs slower than the baseline. Only the
# testbench's own cycle watchdog ends a run as a kill.
declare -A limit
baseline_failed=0

# A shared machine can slow a baseline far past the usual run limits of the
# list and of the unit benches, so the baselines get an hour each.
run_baseline() {
  local test=$1
  local log=$outdir/baseline.${test//\//_}.log
  local start=$(date +%s)
  if TEST_RUN_TIMEOUT=3600 TEST_TIMEOUT=3600 make -C "$outdir/base" --no-print-directory test-one TEST="$test" \
      BUILD="$outdir/base/build/${test//\//_}" > "$log" 2>&1; then
    echo $(( $(date +%s) - start )) > "$log.seconds"
  fi
}

# The baselines share nothing but the read-only copy, so they run side by side
running=0
for test in $(printf '%s\n' "${rows[@]}" | cut -f8 | sort -u); do
  run_baseline "$test" &
  running=$(( running + 1 ))
  if (( running >= jobs )); then
    wait -n || true
    running=$(( running - 1 ))
  fi
done
wait

for test in $(printf '%s\n' "${rows[@]}" | cut -f8 | sort -u); do
  log=$outdir/baseline.${test//\//_}.log
  if [[ -f $log.seconds ]]; then
    seconds=$(cat "$log.seconds")
    limit[$test]=$(( seconds * 20 > 300 ? seconds * 20 : 300 ))
    echo "baseline $test: passed in ${seconds}s"
  else
    echo "baseline $test: FAILED, its mutants cannot run (see $log)"
    baseline_failed=1
  fi
done

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_one() {
  local row=$1
  local id unit class file line old new test
  IFS=$'\t' read -r id unit class file line old new test <<< "$row"
  local dir=$outdir/work/$id
  local log=$outdir/work/$id.log
  local status start

  start=$(date +%s)
  if [[ -z ${limit[$test]:-} ]]; then
    status=untested
  else
    mkdir -p "$dir"
    (cd "$outdir/base" && tar --exclude=./build -cf - .) | tar -xf - -C "$dir"

    # Find the line by its number, or by its text where it has moved
    local found
    found=$(awk -v want="$old" -v line="$line" '
      { body = $0; p = index(body, "//"); if (p) body = substr(body, 1, p - 1)
        gsub(/\t/, " ", body); sub(/^[ ]+/, "", body); sub(/[ ]+$/, "", body) }
      body == want { hits[++n] = NR; if (NR == line + 0) exact = NR }
      END { if (exact) print exact; else if (n == 1) print hits[1] }' "$dir/$file")
    if [[ -z $found ]]; then
      status=line-gone
    else
      awk -v at="$found" -v new="$new" '
        NR == at { lead = $0; sub(/[^ \t].*$/, "", lead); print lead new; next }
        { print }' "$dir/$file" > "$dir/$file.mutant"
      mv "$dir/$file.mutant" "$dir/$file"

      if ! make -C "$dir" --no-print-directory build-check BUILD="$dir/build" > "$log" 2>&1; then
        status=no-build
      else
        local rc=0
        TEST_RUN_TIMEOUT=${limit[$test]} TEST_TIMEOUT=${limit[$test]} timeout "${limit[$test]}" \
          make -C "$dir" --no-print-directory test-one TEST="$test" \
          BUILD="$dir/build" >> "$log" 2>&1 || rc=$?
        # A wall-clock limit inside the test target shows only in its log
        if (( rc == 0 )); then
          status=survived
        elif (( rc == 124 || rc == 137 )) ||
             grep -qE 'TIMED OUT after|: FAILED in [0-9]+ s, exit (124|137)' "$log"; then
          status=timeout
        else
          status=killed
        fi
      fi
    fi
    rm -rf "$dir"
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$status" "$(( $(date +%s) - start ))" \
    > "$outdir/work/$id.result"
}

# -----------------------------------------------------------------------------
# All mutants
# -----------------------------------------------------------------------------
running=0
for row in "${rows[@]}"; do
  run_one "$row" &
  running=$(( running + 1 ))
  if (( running >= jobs )); then
    wait -n || true
    running=$(( running - 1 ))
  fi
done
wait

# Survivors claimed equivalent are proved again here
equivalents=$here/equivalent.tsv
printf 'id\tunit\ttest\tstatus\tseconds\n' > "$outdir/results.tsv"
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  if [[ ! -f $outdir/work/$id.result ]]; then
    printf '%s\t-\t-\tcrashed\t0\n' "$id" >> "$outdir/results.tsv"
    continue
  fi
  result=$(cat "$outdir/work/$id.result")
  claim=$(awk -F'\t' -v id="$id" '$1 == id { print $2 "\t" $3 "\t" $5 }' "$equivalents" 2>/dev/null || true)
  if [[ $result == *$'\t'survived$'\t'* && -n $claim ]]; then
    IFS=$'\t' read -r module files miter <<< "$claim"
    [[ $files == - ]] && files=""
    options=()
    [[ -n $miter ]] && options=(-m "$miter")
    # shellcheck disable=SC2086
    if PROOF_DIR=$outdir/proofs "$here/prove.sh" "${options[@]}" "$id" "$module" $files; then
      result=${result/$'\t'survived$'\t'/$'\t'equivalent$'\t'}
    fi
  fi
  printf '%s\n' "$result" >> "$outdir/results.tsv"
done

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
# A build error, a line that is gone and a time-out are never kills. A
# survivor passes only if it was proved equivalent above, or is waived with a
# reason, and at most two are.
waived=$(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/ && $2 != "" { print $1 }' "$waivers" 2>/dev/null || true)
(( $(grep -c . <<< "$waived" || true) <= max_waived )) || { echo "more than $max_waived waivers" >&2; exit 1; }

column -t -s $'\t' "$outdir/results.tsv"
awk -F'\t' -v waived="$waived" '
  BEGIN { n = split(waived, w, "\n"); for (i = 1; i <= n; i++) ok[w[i]] = 1 }
  NR == 1 { next }
  { count[$4]++ }
  $4 == "survived" && ($1 in ok) { count["waived"]++; count["survived"]--; next }
  $4 != "killed" && $4 != "equivalent" { bad++ }
  END {
    printf "%d mutants: %d killed, %d equivalent, %d survived, %d waived, %d timeout, %d no-build, %d line-gone, %d untested\n",
      NR - 1, count["killed"], count["equivalent"], count["survived"], count["waived"], count["timeout"],
      count["no-build"], count["line-gone"], count["untested"] + count["crashed"]
    exit (bad > 0)
  }' "$outdir/results.tsv" | tee "$outdir/summary.txt"
status=${PIPESTATUS[0]}
(( baseline_failed == 0 && status == 0 ))
