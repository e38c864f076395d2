+incdir+rtl/include
rtl/hu/dnb_hu_direct.v
rtl/hu/dnb_hu_stage.v
rtl/hu/dnb_hu_regs.v
rtl/hu/dnb_hu_ring_fetch.v
rtl/hu/dnb_hu_ring_cpl.v
rtl/hu/dnb_hu_ring.v
