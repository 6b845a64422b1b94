+incdir+rtl
rtl/common/bw_ram_sp.v
rtl/common/bw_fifo.v
rtl/common/bw_mul_pipe.v
rtl/prc/bw_prc_delay.v
rtl/prc/bw_prc_convert.v
rtl/prc/bw_prc.v
