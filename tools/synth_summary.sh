#!/usr/bin/env bash
# =============================================================================
# synth_summary.sh : condense the synthesis reports into a summary
# =============================================================================
#
# Usage: synth_summary.sh OUTDIR LOG
# Every line of the reports read here must be understood, and every figure
# must be found, or the summary fails.
set -euo pipefail

outdir=$1
log=$2

fail() {
  echo "synth summary: $*" >&2
  exit 1
}

for report in results.rpt paths.rpt endpoints.rpt area.rpt estimate.rpt; do
  [[ -s $outdir/$report ]] || fail "report $report is missing or empty"
done
[[ -s $log ]] || fail "log $log is missing or empty"

# -----------------------------------------------------------------------------
# Log
# -----------------------------------------------------------------------------
# A constraint that did not run is only a warning to the synthesizer, so it is
# made an error here.
if grep -E '^(ERROR|Error)|\[SDC-002\]' "$log" >&2; then
  fail "the log holds errors or constraints that did not run"
fi
estimate=$(grep -E '^Note: \[FLOW-040\]' "$log" | sed 's/^Note: \[FLOW-040\] //') ||
  fail "no closing estimate (FLOW-040) in the log"
if grep -E '\[FLOW-042\]' "$log" >&2; then
  echo "synth summary: the clock is out of reach (FLOW-042)" >&2
fi

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
read -r cells registers area slack tns < <(awk '
  /^# generated-by:/          { next }
  /^cells [0-9]+$/            { cells = $2; next }
  /^registers [0-9]+$/        { regs = $2; next }
  /^area [0-9.]+$/            { area = $2; next }
  /^worst slack -?[0-9.]+$/   { slack = $3; next }
  /^total negative slack -?[0-9.]+$/ { tns = $4; next }
  /^cpu [0-9.]+ s$/           { next }
  /^peak memory [0-9]+ [KMG]B$/ { next }
  /^slacks are by ideal clocks and wires by fan-out alone, before any repair; FLOW-040 counts an estimate of the layout$/ { next }
  { print "unparsed line in results.rpt: " $0 > "/dev/stderr"; bad = 1 }
  END {
    if (bad || cells == "" || regs == "" || area == "" || slack == "" || tns == "") exit 1
    print cells, regs, area, slack, tns
  }' "$outdir/results.rpt") || fail "results.rpt is incomplete or holds unparsed lines"

awk '
  /^area [0-9.]+$/ { found = 1; next }
  { print "unparsed line in area.rpt: " $0 > "/dev/stderr"; bad = 1 }
  END { exit (bad || !found) }' "$outdir/area.rpt" || fail "area.rpt is incomplete or holds unparsed lines"

period=$(awk '/^Module [^ ]+: period [0-9.]+,/ { sub(",", "", $4); print $4; exit }' "$outdir/estimate.rpt")
[[ -n $period ]] || fail "no clock period in estimate.rpt"

# Latest path between registers by the layout estimate, which the port
# budgets would otherwise hide behind port-to-port paths. An SRAM macro's
# output pin counts as a register, because the macro registers its read.
internal=$(awk '
  /^Path from [^ ]+\/[^ ]+ to [^ ]+\$_[A-Z0-9_]+\/D: / {
    sub(/^Path from /, ""); sub(/: starts at .*, slack /, ", slack "); print; exit
  }' "$outdir/estimate.rpt")
[[ -n $internal ]] || fail "no register-to-register path in estimate.rpt"

# -----------------------------------------------------------------------------
# Worst path
# -----------------------------------------------------------------------------
read -r endpoint startpoint levels path_slack < <(awk '
  /^Endpoint .*, slack -?[0-9.]+$/ {
    paths++
    if (paths == 1) { end = $2; sub(",$", "", end); slack = $NF }
    next
  }
  /^Startpoint .*, (rising|falling) edge of / { if (paths == 1) start = $2; sub(",$", "", start); next }
  /^ +delay +time +fanout +load +slew +pins \(cell\) net$/ { next }
  /^ +-?[0-9.]+ +-?[0-9.]+ [v^] +[0-9]+ +[0-9.]+ +[0-9.]+ +.* -> .* \(.*\) .*$/ {
    if (paths == 1) levels++
    next
  }
  /^ +-?[0-9.]+ +-?[0-9.]+ +input delay and latency$/ { next }
  /^ +-?[0-9.]+ +-?[0-9.]+ [v^] +[0-9]+ +[0-9.]+ +[0-9.]+ +[^ ]+ \(port\) [^ ]+$/ { next }
  /^ +-?[0-9.]+ +arrival at / { next }
  /^ +-?[0-9.]+ +required$/   { next }
  /^ +-?[0-9.]+ +slack \((met|VIOLATED|violated)\)$/ { next }
  /^$/ { next }
  { print "unparsed line in paths.rpt: " $0 > "/dev/stderr"; bad = 1 }
  END {
    if (bad || paths == 0 || start == "" || levels == "") exit 1
    print end, start, levels, slack
  }' "$outdir/paths.rpt") || fail "paths.rpt is incomplete or holds unparsed lines"

[[ $path_slack == "$slack" ]] || fail "worst path slack $path_slack differs from worst slack $slack"

# Five worst endpoints before repair, one line each in the report
worst_endpoints=$(awk '
  /^Endpoint [^ ]+, slack -?[0-9.]+, from [^ ]+$/ {
    if (++count <= 5) {
      end = $2; sub(",$", "", end); slack = $4; sub(",$", "", slack)
      printf "%s ns at %s (from %s)\n", slack, end, $NF
    }
    next
  }
  /^$/ { next }
  { print "unparsed line in endpoints.rpt: " $0 > "/dev/stderr"; bad = 1 }
  END { exit (bad || count == 0) }' "$outdir/endpoints.rpt") ||
  fail "endpoints.rpt is empty or holds unparsed lines"

# The report's slacks are taken with ideal clocks and wires and before any
# repair, and the synthesizer trades time it judges spare for area, so the
# verdict goes by its closing estimate of the layout.
if [[ $estimate =~ the\ clock\ of\ [0-9.]+\ ns\ is\ met\ with\ ([0-9.]+)\ ns\ to\ spare ]]; then
  met=met
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $estimate =~ the\ clock\ of\ [0-9.]+\ ns.*\ by\ ([0-9.]+)\ ns ]]; then
  met="not met"
  estimate_slack=-${BASH_REMATCH[1]}
elif [[ $estimate =~ the\ clock\ of\ [0-9.]+\ ns ]]; then
  met="not met"
  estimate_slack=none
else
  fail "the closing estimate (FLOW-040) names no clock"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
{
  printf '%-26s %s ns\n' "clock period" "$period"
  printf '%-26s %s ns (ideal clocks, wires by fan-out)\n' "worst slack before repair" "$slack"
  printf '%-26s %s ns (%s, layout estimate with repair buffers)\n' "worst slack after repair" "$estimate_slack" "$met"
  printf '%-26s %s ns, before repair\n' "total negative slack" "$tns"
  printf '%-26s %s\n' "worst path start" "$startpoint"
  printf '%-26s %s\n' "worst path end" "$endpoint"
  printf '%-26s %s\n' "worst path levels" "$levels"
  printf '%-26s %s\n' "cells" "$cells"
  printf '%-26s %s\n' "registers" "$registers"
  printf '%-26s %s um2\n' "area" "$area"
  printf '%-26s %s\n' "register path" "$internal"
  printf '%-26s %s\n' "layout estimate" "$estimate"
  while read -r line; do
    printf '%-26s %s\n' "worst endpoint" "$line"
  done <<< "$worst_endpoints"
} > "$outdir/summary.txt"
cat "$outdir/summary.txt"

[[ $met == met ]] || fail "the clock of $period ns is not met"
