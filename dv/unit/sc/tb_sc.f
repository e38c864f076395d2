-f rtl/ms/dnb_ms.f
-f rtl/ta/dnb_ta.f
-f rtl/ss/dnb_ss.f
-f rtl/sc/dnb_sc_scrub.f
dv/checkers/dnb_ms_chk.sv
dv/checkers/dnb_sc_chk.sv
dv/unit/sc/tb_sc.sv
