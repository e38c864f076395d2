+incdir+rtl/include
rtl/hu/dnb_hu_direct.v
rtl/hu/dnb_hu_regs.v
