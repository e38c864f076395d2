# =============================================================================
# dnb_fv.sby : table invariant proofs at 8 entries and 8-bit fields
# =============================================================================

[tasks]
table_order table bmc order
table_count table bmc count
slot_bmc slot bmc zinit
free_prove free prove zinit
grant_prove grant prove zinit
place_order place pbmc porder
place_count place pbmc pcount
place_reach place reach

[options]
bmc: mode bmc
table: depth 120
# The order lemma assumes a registered value, which must not be moved to the
# cycle that it describes.
table: assume_early off
slot: depth 60
slot: assume_early off
prove: mode prove
prove: depth 12
place: depth 98
reach: mode cover
pbmc: mode bmc

[engines]
bmc: abc bmc3
reach: smtbmc yices
pbmc: smtbmc bitwuzla
prove: smtbmc yices

[script]
order: read_slang -D FORMAL -D ORDER_ONLY -I . -F dnb_fv_src.f --top dnb_fv_table
count: read_slang -D FORMAL -D COUNT_ONLY -I . -F dnb_fv_src.f --top dnb_fv_table
slot: read_slang -D FORMAL -D COUNT_ONLY -D SLOT_ONLY -D FROM_RESET -I . -F dnb_fv_src.f --top dnb_fv_table
free: read_slang -D FORMAL -I . -F dnb_fv_src.f --top dnb_fv_free
grant: read_slang -D FORMAL -I . -F dnb_fv_src.f --top dnb_fv_grant
porder: read_slang -D FORMAL -D ORDER_ONLY -I . -F dnb_fv_src.f --top dnb_fv_place_table
pcount: read_slang -D FORMAL -D COUNT_ONLY -I . -F dnb_fv_src.f --top dnb_fv_place_table
reach: read_slang -D FORMAL -I . -F dnb_fv_src.f --top dnb_fv_place_table
prep -flatten
memory_map -formal
opt -full
techmap
opt -fast
# In the induction proofs registers without reset and RAM words start at
# zero, the state that the sweeps leave. The table proofs leave them free and
# constrain the start table by assumptions instead. Undefined values left by
# out-of-range selects become free inputs.
zinit: setundef -zero -init
setundef -anyseq
opt -fast

[files]
dnb_fv_src.f
../rtl/include/dnb_params.vh
../rtl/include/dnb_entry_defs.vh
../rtl/include/dnb_place_defs.vh
../rtl/include/dnb_key_defs.vh
../rtl/include/dnb_cmd_defs.vh
../rtl/ue/dnb_ue_tree.v
../rtl/ue/dnb_ue_find.v
../rtl/ue/dnb_ue_near.v
../rtl/ue/dnb_ue_expand.v
../rtl/ue/dnb_ue_free.v
../rtl/ue/dnb_ue_fields.v
../rtl/ue/dnb_ue_check.v
../rtl/ue/dnb_ue_entry.v
../rtl/ue/dnb_ue_bounds.v
../rtl/ue/dnb_ue_chain.v
../rtl/ue/dnb_ue_rank.v
../rtl/ue/dnb_ue_sets.v
../rtl/ue/dnb_ue_place.v
../rtl/ue/dnb_ue_pin.v
../rtl/ue/dnb_ue_intake.v
../rtl/ue/dnb_ue_control.v
../rtl/ue/dnb_ue_engine.v
../rtl/common/dnb_secded_enc.v
../rtl/common/dnb_secded_dec.v
../rtl/common/dnb_ram_1p.v
../rtl/ta/dnb_ta_bank.v
../rtl/ta/dnb_ta_array.v
../rtl/ms/dnb_ms_sched.v
../rtl/sc/dnb_sc_sram_scrub.v
../rtl/ss/dnb_ss_store.v
dnb_fv_env.sv
dnb_fv_table.sv
dnb_fv_free.sv
dnb_fv_grant.sv
dnb_fv_progress.sv
dnb_fv_place_env.sv
dnb_fv_place_table.sv
