rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
dv/unit/secded/tb_secded.sv
