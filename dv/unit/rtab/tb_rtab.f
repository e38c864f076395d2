rtl/common/dnb_ram_1p.v
rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
rtl/ue/dnb_ue_rtab.v
dv/checkers/dnb_rtab_chk.sv
dv/unit/rtab/tb_rtab.sv
