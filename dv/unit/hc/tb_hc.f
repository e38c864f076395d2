-f rtl/hc/dnb_hc.f
dv/checkers/dnb_hc_chk.sv
dv/unit/hc/tb_hc.sv
