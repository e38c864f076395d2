+incdir+rtl/include
rtl/common/dnb_secded_enc.v
rtl/common/dnb_secded_dec.v
rtl/common/dnb_ram_1p.v
rtl/sc/dnb_sc_sram_scrub.v
rtl/as/dnb_as_store.v
rtl/ss/dnb_ss_store.v
dv/checkers/dnb_sram_scrub_chk.sv
dv/unit/srscrub/tb_srscrub.sv
