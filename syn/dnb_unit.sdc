# =============================================================================
# dnb_unit.sdc : timing constraints for a unit synthesized alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A unit's neighbours are not known here, so every port gets the block's
# budget of 40% of the period outside the unit. Port paths therefore read
# pessimistically, and register-to-register paths are the figure of merit.
set port_max [expr {0.40 * $clock_period}]
set port_min 0.0

set_input_delay  -clock clk -max $port_max [all_inputs -no_clocks]
set_input_delay  -clock clk -min $port_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min $port_min [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n comes from the block's reset synchronizer and reaches only clear pins,
# which are not timed before the layout flow builds the reset tree. The arbiter
# has no register, and a cut to no pin would be dropped with a warning.
set_false_path -from [get_ports rst_n]
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
