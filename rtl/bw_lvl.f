+incdir+rtl
rtl/common/bw_crc32_step.v
rtl/common/bw_ram_sp.v
rtl/lvl/bw_lvl_hash.v
rtl/lvl/bw_lvl_pick.v
rtl/lvl/bw_lvl.v
