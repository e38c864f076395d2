+incdir+rtl/include
rtl/common/dnb_rst_sync.v
rtl/common/dnb_fifo.v
