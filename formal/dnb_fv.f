// =============================================================================
// dnb_fv.f : proof harness sources for the simulator
// =============================================================================
+incdir+rtl/include
-f rtl/ue/dnb_ue.f
-f rtl/common/dnb_common.f
rtl/common/dnb_clk_gate.v
rtl/ta/dnb_ta_bank.v
rtl/ta/dnb_ta_array.v
rtl/ms/dnb_ms_sched.v
rtl/sc/dnb_sc_sram_scrub.v
rtl/ss/dnb_ss_store.v
formal/dnb_fv_check.sv
formal/dnb_fv_env.sv
formal/dnb_fv_table.sv
formal/dnb_fv_free.sv
formal/dnb_fv_grant.sv
formal/dnb_fv_progress.sv
formal/dnb_fv_place_env.sv
formal/dnb_fv_place_table.sv
formal/dnb_fv_bind.sv
formal/dnb_fv_decide.sv
formal/dnb_fv_exec.sv
