+incdir+rtl
rtl/common/bw_crc32_step.v
rtl/common/bw_ram_sp.v
rtl/oid/bw_oid_hash.v
rtl/oid/bw_oid_stash.v
rtl/oid/bw_oid_chain.v
rtl/oid/bw_oid.v
formal/oid/bw_formal_oid.sv
