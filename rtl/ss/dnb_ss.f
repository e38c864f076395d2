+incdir+rtl/include
rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
rtl/common/dnb_ram_1p.v
rtl/sc/dnb_sc_sram_scrub.v
rtl/ss/dnb_ss_store.v
