+incdir+rtl/include
rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
rtl/common/dnb_ram_1p.v
-f rtl/re/dnb_re.f
dv/checkers/dnb_re_chk.sv
dv/checkers/dnb_re_backing_chk.sv
dv/unit/rebacking/tb_rebacking.sv
