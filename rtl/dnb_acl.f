// =============================================================================
// dnb_acl.f : source list of the whole block
// =============================================================================
+incdir+rtl/include
-f rtl/common/dnb_common.f
-f rtl/common/dnb_hums_common.f
-f rtl/kb/dnb_kb.f
-f rtl/re/dnb_re.f
-f rtl/ta/dnb_ta.f
-f rtl/pr/dnb_pr.f
-f rtl/as/dnb_as.f
-f rtl/ss/dnb_ss.f
-f rtl/ms/dnb_ms.f
-f rtl/hu/dnb_hu.f
-f rtl/top/dnb_top.f
