rtl/top/dnb_top_arb.v
rtl/top/dnb_acl_top.v
