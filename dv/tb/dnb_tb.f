// =============================================================================
// dnb_tb.f : top-level testbench sources, run from the repository root
// =============================================================================
-f rtl/dnb_acl.f

+incdir+rtl/include
+incdir+dv/tb
+define+DNB_RULES_RS=u_rs
+incdir+dv/tests

// Bound checkers
dv/checkers/dnb_fifo_chk.sv
dv/checkers/dnb_kb_chk.sv
dv/checkers/dnb_re_chk.sv
dv/checkers/dnb_ta_chk.sv
dv/checkers/dnb_pr_chk.sv
dv/checkers/dnb_as_chk.sv
dv/checkers/dnb_ss_chk.sv
dv/checkers/dnb_ms_chk.sv
dv/checkers/dnb_hu_chk.sv
dv/checkers/dnb_hc_chk.sv
dv/checkers/dnb_ring_chk.sv
dv/checkers/dnb_re_backing_chk.sv
dv/checkers/dnb_sram_scrub_chk.sv
dv/checkers/dnb_errq_chk.sv
dv/checkers/dnb_sc_chk.sv
dv/checkers/dnb_rtab_chk.sv
dv/checkers/dnb_ue_chk.sv
dv/checkers/dnb_ue_place_chk.sv
dv/checkers/dnb_ue_rank_chk.sv
dv/checkers/dnb_rs_chk.sv
dv/checkers/dnb_rules_chk.sv
dv/checkers/dnb_top_chk.sv
dv/checkers/dnb_top_arb_chk.sv
dv/checkers/dnb_scrub_race_chk.sv
dv/checkers/dnb_cover.sv

// Testbench
dv/tb/dnb_tb_if.sv
dv/tb/dnb_axi_mem.sv
dv/tb/dnb_tb_pkg.sv
dv/tb/tb_top.sv

// Bound checkers that report to the testbench
dv/checkers/dnb_move_probe.sv
dv/checkers/dnb_slot_probe.sv
