[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -D BW_PROOF -G NUM_ORDERS=4 -G ORDER_W=2 bw_ram_sp.v bw_ost_free.v bw_formal_free.sv --top bw_formal_free
prep -top bw_formal_free

[files]
../../rtl/bw_defs.vh
../../rtl/common/bw_ram_sp.v
../../rtl/eng/bw_ost_free.v
bw_formal_free.sv
