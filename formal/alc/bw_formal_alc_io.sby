[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -I. -D BW_PROOF -G ORDERS=1 -G IO_ORDERS=1 -G STEP_BOUND=35 --single-unit bw_formal_alc_defs.vh bw_fifo.v bw_alc_walker.v bw_alc_head.v bw_alc.v bw_formal_alc.sv --top bw_formal_alc
prep -top bw_formal_alc
memory_map
opt -full

[files]
bw_formal_alc_defs.vh
../../rtl/bw_defs.vh
../../rtl/common/bw_fifo.v
../../rtl/alc/bw_alc_walker.v
../../rtl/alc/bw_alc_head.v
../../rtl/alc/bw_alc.v
bw_formal_alc.sv
