# =============================================================================
# dnb_fv.sby : table invariant proofs at 8 entries and 8-bit fields
# =============================================================================

[tasks]
table_order table bmc order
table_count table bmc count
slot_bmc slot bmc zinit
free_prove free prove zinit
grant_prove grant prove zinit
place_order place pbmc porder cut long
place_count place pbmc pcount cut long
place_reach place reach cut
place_order_short place pbmc porder cut short
place_count_short place pbmc pcount cut short
place_order_mid place pbmc porder cut mid
place_count_mid place pbmc pcount cut mid

[options]
# The row clock gates need the prover's clock model. Every step is half a
# period, so each depth below is twice the number of clock cycles.
multiclock on
bmc: mode bmc
table: depth 240
# The order lemma assumes a registered value, which must not be moved to the
# cycle that it describes.
table: assume_early off
slot: depth 120
slot: assume_early off
prove: mode prove
prove: depth 24
long: depth 140
# The short tasks run in CI. Under the clock model the 20-cycle tasks (mid)
# took about half an hour each, over the time CI can give a task.
short: depth 32
mid: depth 40
reach: depth 160
reach: mode cover
pbmc: mode bmc

[engines]
bmc: abc bmc3
reach: smtbmc yices
pbmc: smtbmc bitwuzla
prove: smtbmc yices

[script]
read_verilog -formal dnb_fv_clock.v
order: read_slang -D FORMAL -D ORDER_ONLY -I . -F dnb_fv_src.f --top dnb_fv_table
count: read_slang -D FORMAL -D COUNT_ONLY -I . -F dnb_fv_src.f --top dnb_fv_table
slot: read_slang -D FORMAL -D COUNT_ONLY -D SLOT_ONLY -D FROM_RESET -I . -F dnb_fv_src.f --top dnb_fv_table
free: read_slang -D FORMAL -I . -F dnb_fv_src.f --top dnb_fv_free
grant: read_slang -D FORMAL -I . -F dnb_fv_src.f --top dnb_fv_grant
porder: read_slang -D FORMAL -D SCALE_CUT -D ORDER_ONLY -I . -F dnb_fv_src.f --top dnb_fv_place_table
pcount: read_slang -D FORMAL -D SCALE_CUT -D COUNT_ONLY -I . -F dnb_fv_src.f --top dnb_fv_place_table
reach: read_slang -D FORMAL -D SCALE_CUT -I . -F dnb_fv_src.f --top dnb_fv_place_table
prep -flatten
# The rank unit's ready flag and multiply product become free inputs, which
# the harness constrains (SCALE_CUT).
cut: select -assert-count 2 w:u_env.u_place.u_rank.ready_q w:u_env.u_place.u_rank.product
cut: cutpoint -noscopeinfo w:u_env.u_place.u_rank.ready_q w:u_env.u_place.u_rank.product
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
dnb_fv_clock.v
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
../rtl/common/dnb_clk_gate.v
../rtl/ta/dnb_ta_bank.v
../rtl/ta/dnb_ta_array.v
../rtl/ms/dnb_ms_sched.v
../rtl/sc/dnb_sc_sram_scrub.v
../rtl/ss/dnb_ss_store.v
dnb_fv_check.sv
dnb_fv_env.sv
dnb_fv_table.sv
dnb_fv_free.sv
dnb_fv_grant.sv
dnb_fv_progress.sv
dnb_fv_place_env.sv
dnb_fv_place_table.sv
