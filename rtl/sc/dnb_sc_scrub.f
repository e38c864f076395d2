+incdir+rtl/include
rtl/sc/dnb_sc_scrub_find.v
rtl/sc/dnb_sc_mirror.v
rtl/sc/dnb_sc_scrub.v
