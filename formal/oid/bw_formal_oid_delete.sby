[options]
mode bmc
depth 4

[engines]
abc bmc3

[script]
read_slang -I. -D BW_PROOF -D BW_PROOF_TABLE -D BW_PROOF_OP -G OP=2 -G BOUND=3 --single-unit bw_formal_oid_defs.vh bw_crc32_step.v bw_ram_sp.v bw_oid_hash.v bw_oid_stash.v bw_oid_chain.v bw_oid.v bw_formal_oid.sv --top bw_formal_oid
prep -top bw_formal_oid

[files]
bw_formal_oid_defs.vh
../../rtl/bw_defs.vh
../../rtl/common/bw_crc32_step.v
../../rtl/common/bw_ram_sp.v
../../rtl/oid/bw_oid_hash.v
../../rtl/oid/bw_oid_stash.v
../../rtl/oid/bw_oid_chain.v
../../rtl/oid/bw_oid.v
bw_formal_oid.sv
