[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -D BW_PROOF -G SCAN=0 -G WALK_BOUND=12 -G ENG_BOUND=16 --single-unit bw_formal_bmp_defs.vh bw_ram_sp.v bw_bmp_walker.v bw_bmp.v bw_formal_bmp_walk.sv bw_formal_bmp.sv --top bw_formal_bmp
prep -top bw_formal_bmp
memory_map
opt -fast

[files]
bw_formal_bmp_defs.vh
../../rtl/bw_defs.vh
../../rtl/common/bw_ram_sp.v
../../rtl/bmp/bw_bmp_walker.v
../../rtl/bmp/bw_bmp.v
bw_formal_bmp_walk.sv
bw_formal_bmp.sv
