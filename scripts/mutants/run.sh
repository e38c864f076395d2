#!/usr/bin/env bash
# =============================================================================
# run.sh : run the mutant table against copies of the tree
# =============================================================================
#
# Usage: scripts/mutants/run.sh OUTDIR all|UNIT..
# Each mutant is applied to its own copy of the tracked files under OUTDIR
# and run once, on the seed and plusargs of the run column of its row. A run
# of "-" is the first seed of the test's first line in dv/tests/tests.list,
# with that line's plusargs, and a run that begins with a test or unit bench
# name (unit/srscrub 1) runs that one in place of the row's test. The product
# tree is only read. SIM is the
# simulator command and SIM_FAILURE the pattern of its run-time failure
# reports, both set by the Makefile.
set -euo pipefail

outdir=${1:?usage: run.sh OUTDIR all|UNIT..}
shift
(( $# > 0 )) || { echo "usage: run.sh OUTDIR all|UNIT.." >&2; exit 1; }
[[ -n ${SIM:-} && -n ${SIM_FAILURE:-} ]] || { echo "SIM and SIM_FAILURE must be set" >&2; exit 1; }
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
waivers=$here/waivers.tsv
jobs=${MUTANT_JOBS:-$(nproc)}
max_waived=2

mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)
rm -rf "$outdir/base" "$outdir/work" "$outdir/baseline" "$outdir/results.tsv"
mkdir -p "$outdir/work" "$outdir/baseline"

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

# Seed and plusargs of a row's run
run_of() {
  local test=$1 run=$2
  if [[ $run != - ]]; then
    echo "$run"
  elif [[ $test == unit/* ]]; then
    echo 1
  else
    awk -v name="$test" '$1 == name { split($2, seeds, ","); $1 = ""; $2 = seeds[1]; sub(/^ +/, ""); print; exit }' \
      "$outdir/base/dv/tests/tests.list"
  fi
}

# One run of TEST in the tree DIR, logged to LOG, with its processor time in
# LOG.cpu. Prints passed, failed (a check, assertion or watchdog of the run
# reported the failure), timeout or no-verdict (an exit without a verdict,
# such as a testbench that did not build).
run_case() {
  local dir=$1 test=$2 run=$3 limit=$4 log=$5
  local seed rc=0 unit
  local -a words plusargs
  read -r -a words <<< "$run"
  seed=${words[0]}
  plusargs=("${words[@]:1}")
  if [[ $test == unit/* ]]; then
    unit=${test#unit/}
    # shellcheck disable=SC2086
    (cd "$dir" && /usr/bin/time -f '%U %S' -o "$log.cpu" timeout "$limit" \
      $SIM -f "dv/unit/$unit/tb_$unit.f" +incdir+rtl/include --top "tb_$unit" --seed "$seed" \
      "${plusargs[@]}") > "$log" 2>&1 || rc=$?
  else
    # shellcheck disable=SC2086
    (cd "$dir" && /usr/bin/time -f '%U %S' -o "$log.cpu" timeout "$limit" \
      $SIM -f dv/tb/dnb_tb.f dv/model/dnb_model.c dv/model/dnb_place.c --top tb_top --seed "$seed" \
      +TEST="$test" "${plusargs[@]}") > "$log" 2>&1 || rc=$?
  fi

  if (( rc == 124 || rc == 137 )); then
    echo timeout
  elif (( rc == 0 )); then
    if [[ $test == unit/* ]] ||
       { grep -qx "TEST PASSED: $test" "$log" && ! grep -q "^TEST FAILED" "$log"; }; then
      echo passed
    else
      echo no-verdict
    fi
  elif grep -qE "$SIM_FAILURE" "$log" || grep -q "^TEST FAILED: $test" "$log"; then
    echo failed
  else
    echo no-verdict
  fi
}

cpu_of() {
  awk '/^[0-9.]+ [0-9.]+$/ { printf "%.1f", $1 + $2 }' "$1.cpu" 2>/dev/null || echo 0
}

# -----------------------------------------------------------------------------
# Baselines
# -----------------------------------------------------------------------------
# Every run named by a selected row must pass on the unmodified copy, and its
# time there, twenty times over and at least five minutes, sets the wall-clock
# limit of its mutants, because a mutant that fails every lookup runs slower
# than the baseline. A shared machine can slow a baseline far past the usual
# run limits, so the baselines get an hour each.
declare -A limit
declare -A run_key
baseline_failed=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ _ _ test run <<< "$row"
  run=${run:--}
  # A run that begins with a name runs that test or bench in place of the row's
  read -r first _ <<< "$run"
  if [[ $run != - && ! $first =~ ^[0-9]+$ ]]; then
    test=$first
    run=${run#"$first"}
    run=${run# }
  fi
  run_key[$id]="$test	$(run_of "$test" "$run")"
done
mapfile -t cases < <(printf '%s\n' "${run_key[@]}" | sort -u)

run_baseline() {
  local index=$1 test run start verdict
  IFS=$'\t' read -r test run <<< "${cases[$index]}"
  start=$(date +%s)
  verdict=$(run_case "$outdir/base" "$test" "$run" 3600 "$outdir/baseline/$index.log")
  printf '%s\t%s\t%s\n' "$verdict" "$(( $(date +%s) - start ))" "$(cpu_of "$outdir/baseline/$index.log")" \
    > "$outdir/baseline/$index.result"
}

running=0
for index in "${!cases[@]}"; do
  run_baseline "$index" &
  running=$(( running + 1 ))
  if (( running >= jobs )); then
    wait -n || true
    running=$(( running - 1 ))
  fi
done
wait

baseline_cpu=0
for index in "${!cases[@]}"; do
  IFS=$'\t' read -r test run <<< "${cases[$index]}"
  verdict=failed seconds=0 cpu=0
  [[ -f $outdir/baseline/$index.result ]] && IFS=$'\t' read -r verdict seconds cpu < "$outdir/baseline/$index.result"
  baseline_cpu=$(awk -v a="$baseline_cpu" -v b="$cpu" 'BEGIN { print a + b }')
  if [[ $verdict == passed ]]; then
    limit[$test	$run]=$(( seconds * 20 > 300 ? seconds * 20 : 300 ))
    echo "baseline $test ($run): passed in ${seconds} s, ${cpu} s of processor time"
  else
    echo "baseline $test ($run): $verdict, its mutants cannot run (see $outdir/baseline/$index.log)"
    baseline_failed=1
  fi
done

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
# Mutants claimed equivalent in equivalent.tsv are proved again on every
# run, before any simulation, because a proof of equivalence settles them.
# A mutant whose proof fails is run like any other, so that it counts as
# killed only if its run fails, and as a survivor otherwise.
equivalents=$here/equivalent.tsv
prove_one() {
  local id=$1 module files miter
  local -a options=()
  IFS=$'\t' read -r module files miter <<< "$2"
  [[ $files == - ]] && files=""
  [[ -n $miter ]] && options=(-m "$miter")
  # shellcheck disable=SC2086
  if PROOF_DIR=$outdir/proofs /usr/bin/time -f '%U %S' -o "$outdir/work/$id.proof.cpu" \
      "$here/prove.sh" "${options[@]}" "$id" "$module" $files > "$outdir/work/$id.proof" 2>&1; then
    touch "$outdir/work/$id.proved"
  fi
}

run_one() {
  local row=$1
  local id unit class file line old new test run
  IFS=$'\t' read -r id unit class file line old new test run <<< "$row"
  local key=${run_key[$id]}
  test=${key%%$'\t'*}
  run=${key#*$'\t'}
  local dir=$outdir/work/$id
  local log=$outdir/work/$id.log
  local status cpu=0 start

  start=$(date +%s)
  claim=$(awk -F'\t' -v id="$id" '$1 == id { print $2 "\t" $3 "\t" $5 }' "$equivalents" 2>/dev/null || true)
  [[ -n $claim ]] && prove_one "$id" "$claim"
  if [[ -f $outdir/work/$id.proved ]]; then
    status=equivalent
  elif [[ -z ${limit[$key]:-} ]]; then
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

      # The whole block must compile for a mutant to count
      if ! make -C "$dir" --no-print-directory build-check BUILD="$dir/build" > "$log.build" 2>&1; then
        status=no-build
      else
        case $(run_case "$dir" "$test" "$run" "${limit[$key]}" "$log") in
          passed) status=survived ;;
          failed) status=killed ;;
          timeout) status=timeout ;;
          *) status=no-verdict ;;
        esac
        cpu=$(cpu_of "$log")
      fi
    fi
    rm -rf "$dir"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$run" "$status" \
    "$(( $(date +%s) - start ))" "$cpu" > "$outdir/work/$id.result"
}

# -----------------------------------------------------------------------------
# All mutants
# -----------------------------------------------------------------------------
# Longest baselines first, so that the last runs side by side are short
mapfile -t order < <(for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  index=$(printf '%s\n' "${cases[@]}" | grep -nxF "${run_key[$id]}" | cut -d: -f1)
  seconds=$(cut -f2 "$outdir/baseline/$(( index - 1 )).result" 2>/dev/null || echo 0)
  printf '%s\t%s\n' "${seconds:-0}" "$row"
done | sort -t$'\t' -k1,1nr -s | cut -f2-)

running=0
for row in "${order[@]}"; do
  run_one "$row" &
  running=$(( running + 1 ))
  if (( running >= jobs )); then
    wait -n || true
    running=$(( running - 1 ))
  fi
done
wait


printf 'id\tunit\ttest\trun\tstatus\tseconds\tcpu\n' > "$outdir/results.tsv"
proof_cpu=0
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  if [[ ! -f $outdir/work/$id.result ]]; then
    printf '%s\t-\t-\t-\tcrashed\t0\t0\n' "$id" >> "$outdir/results.tsv"
    continue
  fi
  result=$(cat "$outdir/work/$id.result")
  if [[ -f $outdir/work/$id.proof ]]; then
    cat "$outdir/work/$id.proof"
    proof_cpu=$(awk -v a="$proof_cpu" '/^[0-9.]+ [0-9.]+$/ { a += $1 + $2 } END { print a }' "$outdir/work/$id.proof.cpu")
  fi
  printf '%s\n' "$result" >> "$outdir/results.tsv"
done

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
# A build error, a run without a verdict, a line that is gone and a time-out
# are never kills. A survivor passes only if it was proved equivalent above,
# or is waived with a reason, and at most two are.
waived=$(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/ && $2 != "" { print $1 }' "$waivers" 2>/dev/null || true)
(( $(grep -c . <<< "$waived" || true) <= max_waived )) || { echo "more than $max_waived waivers" >&2; exit 1; }

column -t -s $'\t' "$outdir/results.tsv"
echo "baselines: ${#cases[@]} runs, ${baseline_cpu} s of processor time; proofs: ${proof_cpu} s of processor time"
awk -F'\t' -v waived="$waived" '
  BEGIN { n = split(waived, w, "\n"); for (i = 1; i <= n; i++) ok[w[i]] = 1 }
  NR == 1 { next }
  { count[$5]++; cpu += $7 }
  $5 == "survived" && ($1 in ok) { count["waived"]++; count["survived"]--; next }
  $5 != "killed" && $5 != "equivalent" { bad++ }
  END {
    printf "%d mutants: %d killed, %d equivalent, %d survived, %d waived, %d timeout, %d no-build, %d no-verdict, %d line-gone, %d untested; %.0f s of processor time in their runs\n",
      NR - 1, count["killed"], count["equivalent"], count["survived"], count["waived"], count["timeout"],
      count["no-build"], count["no-verdict"], count["line-gone"], count["untested"] + count["crashed"], cpu
    exit (bad > 0)
  }' "$outdir/results.tsv" | tee "$outdir/summary.txt"
status=${PIPESTATUS[0]}
(( baseline_failed == 0 && status == 0 ))
