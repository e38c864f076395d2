# =============================================================================
# dnb_fv_parts.sby : table invariants by parts at 8 entries and 8-bit fields
# =============================================================================

[tasks]
decide_prove decide whole prove cut
decide_pair decide prove cut pair
decide_single decide prove cut single
decide_window decide prove cut window
decide_cover decide whole cover cut
decide_short decide whole bmc cut
exec_prove exec prove gated
count_prove count prove gated

[options]
prove: mode prove
decide: depth 20
cover: mode cover
cover: depth 60
bmc: mode bmc
# 25 cycles from any legal table, past the first MOVE in cycle 21
bmc: depth 25
# The row clock gates need the prover's clock model, in which every step is
# half a period.
gated: multiclock on
gated: depth 8

[engines]
decide_prove: abc pdr
pair: abc pdr
single: abc pdr
window: abc pdr
cover: smtbmc yices
bmc: smtbmc bitwuzla
gated: smtbmc bitwuzla

[script]
gated: read_verilog -formal dnb_fv_clock.v
whole: read_slang -D FORMAL -D SCALE_CUT -G FREE_START=1 -I . -F dnb_fv_parts.f --top dnb_fv_decide
pair: read_slang -D FORMAL -D SCALE_CUT -D PAIR_ONLY -G FREE_START=1 -I . -F dnb_fv_parts.f --top dnb_fv_decide
single: read_slang -D FORMAL -D SCALE_CUT -D SINGLE_ONLY -G FREE_START=1 -I . -F dnb_fv_parts.f --top dnb_fv_decide
window: read_slang -D FORMAL -D SCALE_CUT -D ORDER_ASSUMED -G FREE_START=1 -I . -F dnb_fv_parts.f --top dnb_fv_decide
exec: read_slang -D FORMAL -D EXEC_ONLY -I . -F dnb_fv_parts.f --top dnb_fv_exec
count: read_slang -D FORMAL -D COUNT_ONLY -I . -F dnb_fv_parts.f --top dnb_fv_exec
prep -flatten
# The rank unit's ready flag and multiply product become free inputs, which
# the harness constrains (SCALE_CUT).
cut: select -assert-count 2 w:u_place.u_rank.ready_q w:u_place.u_rank.product
cut: cutpoint -noscopeinfo w:u_place.u_rank.ready_q w:u_place.u_rank.product
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
dnb_fv_parts.f
dnb_fv_clock.v
../rtl/include/dnb_params.vh
../rtl/include/dnb_entry_defs.vh
../rtl/include/dnb_place_defs.vh
../rtl/include/dnb_key_defs.vh
../rtl/ue/dnb_ue_tree.v
../rtl/ue/dnb_ue_find.v
../rtl/ue/dnb_ue_near.v
../rtl/ue/dnb_ue_bounds.v
../rtl/ue/dnb_ue_chain.v
../rtl/ue/dnb_ue_rank.v
../rtl/ue/dnb_ue_sets.v
../rtl/ue/dnb_ue_place.v
../rtl/common/dnb_clk_gate.v
../rtl/ta/dnb_ta_bank.v
../rtl/ta/dnb_ta_array.v
../rtl/ms/dnb_ms_sched.v
dnb_fv_bind.sv
dnb_fv_decide.sv
dnb_fv_exec.sv
