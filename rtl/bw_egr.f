+incdir+rtl
rtl/common/bw_fifo.v
rtl/egr/bw_egr.v
