+incdir+rtl/include
rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
rtl/common/dnb_ram_1p.v
rtl/as/dnb_as_store.v
