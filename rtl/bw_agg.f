+incdir+rtl
rtl/common/bw_ram_sp.v
rtl/agg/bw_agg.v
