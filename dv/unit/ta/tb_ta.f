-f rtl/ta/dnb_ta.f
dv/unit/ta/tb_ta.sv
