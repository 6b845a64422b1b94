[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -D BW_PROOF bw_eng_arb.v bw_formal_arb.sv --top bw_formal_arb
prep -top bw_formal_arb

[files]
../../rtl/bw_defs.vh
../../rtl/eng/bw_eng_arb.v
bw_formal_arb.sv
