+incdir+rtl/include
rtl/common/dnb_fifo.v
rtl/sc/dnb_sc_errq.v
dv/checkers/dnb_fifo_chk.sv
dv/checkers/dnb_errq_chk.sv
dv/unit/errq/tb_errq.sv
