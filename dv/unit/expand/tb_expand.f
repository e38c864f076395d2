rtl/ue/dnb_ue_expand.v
rtl/ue/dnb_ue_free.v
dv/unit/expand/tb_expand.sv
