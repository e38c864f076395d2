+incdir+rtl/include
rtl/ms/dnb_ms_sched.v
