// =============================================================================
// dnb_acl.f : source list of the whole block
// =============================================================================
+incdir+rtl/include

// Shared blocks
-f rtl/common/dnb_common.f
-f rtl/common/dnb_hums_common.f

// Units
// The lists of the action store, counters, shadow store, resolver and
// re-encode sequencer also name shared files for their unit testbenches, so
// their own sources are listed here to keep every file named once.
-f rtl/kb/dnb_kb.f
-f rtl/re/dnb_re.f
-f rtl/ta/dnb_ta.f
rtl/pr/dnb_pr_resolver.v
rtl/as/dnb_as_store.v
rtl/hc/dnb_hc_counters.v
rtl/ss/dnb_ss_store.v
-f rtl/ms/dnb_ms.f
-f rtl/hu/dnb_hu.f
-f rtl/sc/dnb_sc_errq.f
-f rtl/sc/dnb_sc_scrub.f
-f rtl/ue/dnb_ue.f
rtl/rs/dnb_rs_check.v
rtl/rs/dnb_rs_vec.v
rtl/rs/dnb_rs_list.v
rtl/rs/dnb_rs_place.v
rtl/rs/dnb_rs_finish.v
rtl/rs/dnb_rs_seq.v

// Top level
-f rtl/top/dnb_top.f
