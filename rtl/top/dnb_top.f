rtl/top/dnb_acl_top.v
