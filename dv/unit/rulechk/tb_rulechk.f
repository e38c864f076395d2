+define+DNB_RULES_CHK_UNIT
-f rtl/common/dnb_common.f
-f rtl/ta/dnb_ta.f
-f rtl/ms/dnb_ms.f
rtl/ue/dnb_ue_free.v
rtl/ue/dnb_ue_rtab.v
dv/checkers/dnb_rules_chk.sv
dv/unit/rulechk/tb_rulechk.sv
