+incdir+rtl/include
rtl/ta/dnb_ta_bank.v
rtl/ta/dnb_ta_array.v
