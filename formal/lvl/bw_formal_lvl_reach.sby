[options]
mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -D BW_PROOF bw_crc32_step.v bw_ram_sp.v bw_lvl_hash.v bw_lvl_pick.v bw_lvl.v bw_formal_lvl.sv --top bw_formal_lvl
prep -top bw_formal_lvl

[files]
../../rtl/bw_defs.vh
../../rtl/common/bw_crc32_step.v
../../rtl/common/bw_ram_sp.v
../../rtl/lvl/bw_lvl_hash.v
../../rtl/lvl/bw_lvl_pick.v
../../rtl/lvl/bw_lvl.v
bw_formal_lvl.sv
