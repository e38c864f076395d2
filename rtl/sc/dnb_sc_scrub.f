+incdir+rtl/include
rtl/sc/dnb_sc_scrub_find.v
rtl/sc/dnb_sc_mirror.v
rtl/sc/dnb_sc_scrub_decide.v
rtl/sc/dnb_sc_scrub_faults.v
rtl/sc/dnb_sc_scrub.v
