+incdir+rtl/include
rtl/ue/dnb_ue_tree.v
rtl/ue/dnb_ue_find.v
rtl/ue/dnb_ue_near.v
rtl/ue/dnb_ue_expand.v
rtl/ue/dnb_ue_free.v
rtl/ue/dnb_ue_rtab.v
rtl/ue/dnb_ue_fields.v
rtl/ue/dnb_ue_check.v
rtl/ue/dnb_ue_entry.v
rtl/ue/dnb_ue_bounds.v
rtl/ue/dnb_ue_chain.v
rtl/ue/dnb_ue_rank.v
rtl/ue/dnb_ue_sets.v
rtl/ue/dnb_ue_place.v
rtl/ue/dnb_ue_pin.v
rtl/ue/dnb_ue_intake.v
rtl/ue/dnb_ue_control.v
rtl/ue/dnb_ue_engine.v
