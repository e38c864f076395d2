# =============================================================================
# signoff.tcl : per-corner slacks and routing state of the final layout
# =============================================================================
# Runs at the end of the final report, with the extracted parasitics loaded,
# and writes the figures that check.sh judges.

# The flow sources this file inside a procedure, so the report name is global.
set ::signoff_report $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $::signoff_report w]
puts $channel "design $::env(DESIGN_NAME)"
close $channel

proc signoff_line { text } {
  set channel [open $::signoff_report a]
  puts $channel $text
  close $channel
}

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------
# One slack per path group, the asynchronous reset checks among them
foreach corner $::env(CORNERS) {
  signoff_line "corner $corner setup"
  report_checks -path_delay max -corner $corner -format slack_only -digits 4 >> $::signoff_report
  signoff_line "corner $corner hold"
  report_checks -path_delay min -corner $corner -format slack_only -digits 4 >> $::signoff_report
}

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------
# 1 when every input has a delay and every endpoint, outputs included, is timed
signoff_line "constrained [check_setup -no_input_delay -unconstrained_endpoints -verbose]"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
signoff_line "routed [design_is_routed]"
signoff_line "end"
