+incdir+rtl
rtl/common/bw_crc32_step.v
rtl/common/bw_fifo.v
rtl/ing/bw_ing.v
