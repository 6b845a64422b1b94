+incdir+rtl
rtl/common/bw_ram_sp.v
rtl/bmp/bw_bmp_walker.v
rtl/bmp/bw_bmp.v
formal/bmp/bw_formal_bmp_walk.sv
formal/bmp/bw_formal_bmp.sv
