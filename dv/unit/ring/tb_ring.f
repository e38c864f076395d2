-f rtl/hu/dnb_hu.f
rtl/common/dnb_clk_gate.v
dv/checkers/dnb_ring_chk.sv
dv/unit/ring/tb_ring.sv
