+incdir+rtl/include
rtl/kb/dnb_kb_builder.v
