#!/usr/bin/env bash
# =============================================================================
# check.sh : judge the layout reports against the sign-off targets
# =============================================================================
#
# Usage: check.sh FLOWDIR TOP SUMMARY
# Fails on a missing report, a line it does not understand, an unrouted net,
# a router DRC violation, or negative setup or hold slack at any corner.
set -euo pipefail

flow=$1
top=$2
summary=$3
base=ihp-sg13g2/$top/base
reports=$flow/reports/$base
results=$flow/results/$base
corners=(slow fast)

fail() {
  echo "pnr check: $*" >&2
  exit 1
}

signoff=$reports/6_signoff.rpt
drc=$reports/5_route_drc.rpt
[[ -s $signoff ]] || fail "$signoff is missing or empty"
[[ -f $drc ]] || fail "$drc is missing"
for result in 6_final.v 6_final.gds 6_final.odb; do
  [[ -s $results/$result ]] || fail "$results/$result is missing"
done

# -----------------------------------------------------------------------------
# Sign-off figures
# -----------------------------------------------------------------------------
declare -A slack
routed=""
constrained=""
section=""
ended=0
while IFS= read -r line; do
  if [[ $line =~ ^design\ [A-Za-z0-9_]+$ ]]; then
    continue
  elif [[ $line =~ ^corner\ ([a-z]+)\ (setup|hold)$ ]]; then
    section="${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
  elif [[ $line =~ ^Group\ +Slack$ || $line =~ ^-+$ || -z ${line// /} ]]; then
    continue
  elif [[ $line =~ ^([A-Za-z0-9_]+)\ +(-?[0-9]+\.[0-9]+)$ && -n $section ]]; then
    # The worst of the path groups counts for the corner.
    value=${BASH_REMATCH[2]}
    if [[ -z ${slack[$section]:-} ]] || awk -v a="$value" -v b="${slack[$section]}" 'BEGIN { exit !(a < b) }'; then
      slack[$section]=$value
    fi
  elif [[ $line =~ ^constrained\ ([01])$ ]]; then
    constrained=${BASH_REMATCH[1]}
  elif [[ $line =~ ^routed\ ([01])$ ]]; then
    routed=${BASH_REMATCH[1]}
  elif [[ $line == end ]]; then
    ended=1
  else
    fail "unparsed line in $signoff: $line"
  fi
done < "$signoff"
(( ended )) || fail "$signoff ends early"
[[ -n $routed ]] || fail "no routing state in $signoff"
[[ -n $constrained ]] || fail "no constraint check in $signoff"

# -----------------------------------------------------------------------------
# Router DRC
# -----------------------------------------------------------------------------
violations=$(grep -c '^[[:space:]]*violation type' "$drc" || true)
if (( violations == 0 )) && grep -q '[^[:space:]]' "$drc"; then
  fail "$drc holds lines that are not violations"
fi

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
misses=()
(( routed == 1 )) || misses+=("unrouted nets")
(( constrained == 1 )) || misses+=("inputs without delay or endpoints not timed (6_report.log)")
(( violations == 0 )) || misses+=("$violations router DRC violations")
{
  printf '%-24s %s\n' "routed" "$([[ $routed == 1 ]] && echo "every net" || echo "NO")"
  printf '%-24s %s\n' "router DRC violations" "$violations"
  printf '%-24s %s\n' "constrained" "$([[ $constrained == 1 ]] && echo "every port and endpoint" || echo "NO")"
  for corner in "${corners[@]}"; do
    for check in setup hold; do
      value=${slack[$corner $check]:-}
      [[ -n $value ]] || fail "no $check slack at the $corner corner"
      printf '%-24s %s ns\n' "$check slack, $corner" "$value"
      if [[ $value == -* ]]; then
        misses+=("negative $check slack at the $corner corner ($value ns)")
      fi
    done
  done
} > "$summary"
cat "$summary"

if (( ${#misses[@]} > 0 )); then
  printf 'pnr check: %s\n' "${misses[@]}" >&2
  exit 1
fi
echo "pnr check: passed"
