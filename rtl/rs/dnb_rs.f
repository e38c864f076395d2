+incdir+rtl/include
rtl/ue/dnb_ue_tree.v
rtl/ue/dnb_ue_find.v
rtl/ue/dnb_ue_expand.v
rtl/ue/dnb_ue_fields.v
rtl/rs/dnb_rs_check.v
rtl/rs/dnb_rs_vec.v
rtl/rs/dnb_rs_list.v
rtl/rs/dnb_rs_place.v
rtl/rs/dnb_rs_finish.v
rtl/rs/dnb_rs_seq.v
