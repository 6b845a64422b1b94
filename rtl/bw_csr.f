+incdir+rtl
rtl/common/bw_fifo.v
rtl/csr/bw_csr_recip_check.v
rtl/csr/bw_csr_counters.v
rtl/csr/bw_csr_stage.v
rtl/csr/bw_csr_cmd.v
rtl/csr/bw_csr.v
