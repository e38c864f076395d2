// =============================================================================
// dnb_tb_gate.f : top-level testbench around a gate-level netlist
// =============================================================================
// The netlist, the cell models and the rows per bank are added by the make
// target. Bound checkers look into RTL modules and are left out.
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
+define+DNB_GATE_LEVEL

dv/tb/dnb_tb_if.sv
dv/tb/dnb_axi_mem.sv
dv/tb/dnb_tb_pkg.sv
dv/tb/tb_top.sv
