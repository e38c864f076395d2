// =============================================================================
// dnb_hc.f : hit counter sources
// =============================================================================
+incdir+rtl/include
rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
rtl/common/dnb_ram_2p.v
rtl/hc/dnb_hc_counters.v
