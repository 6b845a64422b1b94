+incdir+rtl
rtl/common/bw_ram_sp.v
rtl/eng/bw_ost_free.v
formal/free/bw_formal_free.sv
