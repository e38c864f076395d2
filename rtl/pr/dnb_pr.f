+incdir+rtl/include
rtl/common/dnb_prio_enc.v
rtl/pr/dnb_pr_resolver.v
