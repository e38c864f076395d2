+incdir+rtl/include
rtl/hu/dnb_hu_regs.v
