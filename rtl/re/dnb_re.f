+incdir+rtl/include
rtl/re/dnb_re_backing.v
rtl/re/dnb_re_encoder.v
