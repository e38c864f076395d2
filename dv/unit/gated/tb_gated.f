+incdir+rtl/include
rtl/common/dnb_clk_gate.v
rtl/common/dnb_rst_sync.v
rtl/ta/dnb_ta_bank.v
rtl/ta/dnb_ta_array.v
rtl/hu/dnb_hu_ring_fetch.v
dv/unit/gated/tb_gated.sv
