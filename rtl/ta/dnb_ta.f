+incdir+rtl/include
rtl/common/dnb_clk_gate.v
rtl/ta/dnb_ta_bank.v
rtl/ta/dnb_ta_array.v
