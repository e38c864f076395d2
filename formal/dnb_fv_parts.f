// =============================================================================
// dnb_fv_parts.f : proof sources by parts as copied by SymbiYosys
// =============================================================================
dnb_ue_tree.v
dnb_ue_find.v
dnb_ue_near.v
dnb_ue_bounds.v
dnb_ue_chain.v
dnb_ue_rank.v
dnb_ue_sets.v
dnb_ue_place.v
dnb_clk_gate.v
dnb_ta_bank.v
dnb_ta_array.v
dnb_ms_sched.v
dnb_fv_bind.sv
dnb_fv_decide.sv
dnb_fv_exec.sv
