// =============================================================================
// dnb_fv_src.f : proof harness sources as copied by SymbiYosys
// =============================================================================
dnb_ue_tree.v
dnb_ue_find.v
dnb_ue_near.v
dnb_ue_expand.v
dnb_ue_free.v
dnb_ue_fields.v
dnb_ue_check.v
dnb_ue_entry.v
dnb_ue_bounds.v
dnb_ue_chain.v
dnb_ue_rank.v
dnb_ue_sets.v
dnb_ue_place.v
dnb_ue_pin.v
dnb_ue_intake.v
dnb_ue_control.v
dnb_ue_engine.v
dnb_secded_enc.v
dnb_secded_dec.v
dnb_ram_1p.v
dnb_ta_bank.v
dnb_ta_array.v
dnb_ms_sched.v
dnb_sc_sram_scrub.v
dnb_ss_store.v
dnb_fv_env.sv
dnb_fv_table.sv
dnb_fv_free.sv
dnb_fv_grant.sv
dnb_fv_progress.sv
dnb_fv_place_env.sv
dnb_fv_place_table.sv
