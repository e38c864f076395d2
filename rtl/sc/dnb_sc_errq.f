+incdir+rtl/include
rtl/sc/dnb_sc_sram_scrub.v
rtl/sc/dnb_sc_errq.v
