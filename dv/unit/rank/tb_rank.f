rtl/ue/dnb_ue_tree.v
rtl/ue/dnb_ue_near.v
rtl/ue/dnb_ue_rank.v
dv/unit/rank/tb_rank.sv
