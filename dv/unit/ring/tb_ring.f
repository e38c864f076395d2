-f rtl/hu/dnb_hu.f
dv/checkers/dnb_ring_chk.sv
dv/unit/ring/tb_ring.sv
