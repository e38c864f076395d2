# =============================================================================
# dnb_acl.sdc : timing constraints of dnb_acl_top
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]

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
