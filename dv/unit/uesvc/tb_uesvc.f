+incdir+dv/unit/include
-f rtl/ue/dnb_ue.f
-f rtl/common/dnb_common.f
rtl/ta/dnb_ta_bank.v
rtl/ta/dnb_ta_array.v
rtl/ms/dnb_ms_sched.v
rtl/sc/dnb_sc_sram_scrub.v
rtl/ss/dnb_ss_store.v
rtl/as/dnb_as_store.v
dv/checkers/dnb_ue_chk.sv
dv/checkers/dnb_ue_place_chk.sv
dv/checkers/dnb_ue_rank_chk.sv
dv/unit/uesvc/tb_uesvc.sv
dv/model/dnb_place.c
