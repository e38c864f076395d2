-f rtl/pr/dnb_pr.f
dv/unit/pr/tb_pr.sv
