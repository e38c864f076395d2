# =============================================================================
# dnb_unit.sdc : timing constraints for a unit synthesized alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 15.625
# The arbiter has no register and no clock port, so its ports are timed
# against a virtual clock of the same period.
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period $clock_period $clock_port
} else {
  create_clock -name clk -period $clock_period
}

# clk comes from an on-chip PLL. Setup allows its period jitter (0.10 ns) and
# 0.10 ns of skew between the clock roots of units, because each unit is laid
# out with its own tree from its own clk pin and the trees of two neighbours
# will not match once they are assembled. Hold allows that skew alone,
# because launch and capture share one edge and its jitter cancels. Both
# apply to paths inside a unit too, which only adds margin there.
set clock_jitter 0.10
set clock_skew   0.10
set_clock_uncertainty -setup [expr {$clock_jitter + $clock_skew}] [get_clocks clk]
set_clock_uncertainty -hold  $clock_skew [get_clocks clk]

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

# Port drive and load
# Each input is driven by a small buffer of the kit's library in the
# neighbour unit. Each output sees about four cell inputs of 2.5 fF and 60 um
# of wire at 0.17 fF/um, so 0.02 pF is its load.
set port_load 0.02
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# Engine read of the code tables
# The engine reads the active code bank through a combinational port and
# registers the entry in the same cycle, so the read crosses two units. The
# table side gets 60% of the period and the engine 20% at each end, instead
# of 40% at each port, which would leave the table read 20%.
set engine_side [expr {0.20 * $clock_period}]
set table_side  [expr {0.80 * $clock_period}]
set table_inputs  [get_ports -quiet -filter "direction == input" {ue_re_field ue_re_layer ue_re_slot*}]
set table_outputs [get_ports -quiet -filter "direction == output" {re_ue_lo* re_ue_hi* re_ue_valid re_ue_parity_err}]
set engine_outputs [get_ports -quiet -filter "direction == output" {ue_re_field ue_re_layer ue_re_slot*}]
set engine_inputs  [get_ports -quiet -filter "direction == input" {re_ue_lo* re_ue_hi* re_ue_valid re_ue_parity_err}]
if {[llength $table_inputs] > 0} {
  set_input_delay  -clock clk -max $engine_side $table_inputs
  set_output_delay -clock clk -max $engine_side $table_outputs
}
if {[llength $engine_outputs] > 0} {
  set_output_delay -clock clk -max $table_side $engine_outputs
  set_input_delay  -clock clk -max $table_side $engine_inputs
}

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n comes from the block's reset synchronizer, which releases it on clk,
# so the layout times it with the port budgets like any input, recovery and
# removal included. Before placement its net has no buffer tree, so synthesis
# cuts it. A cut that names nothing would be dropped with a warning, so each
# is made only where the unit has the pins.
if {![info exists ::env(DNB_RESET_TREE_BUILT)]} {
  set reset_port [get_ports -quiet rst_n]
  if {[llength $reset_port] > 0} {
    set_false_path -from $reset_port
  }
  set async_pins [all_registers -async_pins]
  if {[llength $async_pins] > 0} {
    set_false_path -to $async_pins
  }
}
