+incdir+rtl
rtl/common/bw_mul_pipe.v
