+incdir+rtl
rtl/common/bw_fifo.v
rtl/alc/bw_alc_walker.v
rtl/alc/bw_alc_head.v
rtl/alc/bw_alc.v
formal/alc/bw_formal_alc.sv
