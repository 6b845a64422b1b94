+incdir+rtl
rtl/common/bw_fifo.v
rtl/ind/bw_ind_port.v
