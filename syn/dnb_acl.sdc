# =============================================================================
# dnb_acl.sdc : timing constraints of dnb_acl_top
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]

# clk comes from an on-chip PLL. Setup allows its period jitter (0.10 ns) and
# 0.10 ns of skew for the clock tree, which synthesis does not build. Hold
# allows the skew alone, because launch and capture share one edge and its
# jitter cancels.
set clock_jitter 0.10
set clock_skew   0.10
set_clock_uncertainty -setup [expr {$clock_jitter + $clock_skew}] [get_clocks clk]
set_clock_uncertainty -hold  $clock_skew [get_clocks clk]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# Each input is driven by a small buffer of the kit's library at the edge of
# the neighbour. Each output sees about four cell inputs of 2.5 fF and 60 um
# of wire at 0.17 fF/um, so 0.02 pF is its load.
set port_load 0.02
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every port is synchronous to clk. The block may use 60% of the period on its
# side of a port, and the neighbour registers or samples within the other 40%.
# A minimum delay of zero holds the block to a plain register-to-register hold
# check at every port.
set port_max [expr {0.40 * $clock_period}]
set port_min 0.0

proc port_inputs {pattern} {
  return [get_ports -filter "direction == input" $pattern]
}
proc port_outputs {pattern} {
  return [get_ports -filter "direction == output" $pattern]
}

# Parser side
# The parser drives the bundle from its own registers and samples key_ready in
# the same cycle to decide whether the key was taken.
set_input_delay  -clock clk -max $port_max [port_inputs key_*]
set_input_delay  -clock clk -min $port_min [port_inputs key_*]
set_output_delay -clock clk -max $port_max [port_outputs key_*]
set_output_delay -clock clk -min $port_min [port_outputs key_*]

# Results
# Results have no ready and are registered by the consumer.
set_output_delay -clock clk -max $port_max [port_outputs res_*]
set_output_delay -clock clk -min $port_min [port_outputs res_*]

# APB4 completer
# The APB bridge drives the request from registers and samples prdata, pready
# and pslverr at the end of the access cycle.
set_input_delay  -clock clk -max $port_max [port_inputs apb_*]
set_input_delay  -clock clk -min $port_min [port_inputs apb_*]
set_output_delay -clock clk -max $port_max [port_outputs apb_*]
set_output_delay -clock clk -min $port_min [port_outputs apb_*]

# AXI4 manager
# The interconnect presents a register slice on every channel.
set_input_delay  -clock clk -max $port_max [port_inputs axi_*]
set_input_delay  -clock clk -min $port_min [port_inputs axi_*]
set_output_delay -clock clk -max $port_max [port_outputs axi_*]
set_output_delay -clock clk -min $port_min [port_outputs axi_*]

# Interrupt
# The interrupt controller registers the level on clk.
set_output_delay -clock clk -max $port_max [get_ports irq]
set_output_delay -clock clk -min $port_min [get_ports irq]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n is asynchronous. It reaches only the clear pins of the two-flop reset
# synchronizer, whose output is released on clk, so the port is given budgets
# like any other and then cut from timing.
set_input_delay  -clock clk -max $port_max [get_ports rst_n]
set_input_delay  -clock clk -min $port_min [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset net drives every clear pin with no
# buffer tree, so its recovery figure means nothing. Synthesis therefore times
# data pins only. The layout flow sets DNB_RESET_TREE_BUILT and times recovery
# and removal at every corner, and it repairs no timing before placement has
# buffered the net.
if {![info exists ::env(DNB_RESET_TREE_BUILT)]} {
  set_false_path -to [all_registers -async_pins]
}
