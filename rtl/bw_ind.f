+incdir+rtl
rtl/common/bw_fifo.v
rtl/common/bw_ram_sp.v
rtl/common/bw_ram_1r1w.v
rtl/ind/bw_ind_port.v
rtl/ind/bw_ind.v
