-f rtl/rs/dnb_rs.f
dv/checkers/dnb_rs_chk.sv
dv/unit/rs/tb_rs.sv
