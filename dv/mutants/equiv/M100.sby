# Miter of the engine op arbiter and its mutated copy from reset, with the end flag low in
# the first cycle after reset as phase control's reset leaves it; both copies power up in
# the same state, so the registers that reset leaves alone start at zero in each
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv gold_arb.v
rename bw_eng_arb bw_eng_arb_gold
read_verilog -sv gate_arb.v
rename bw_eng_arb bw_eng_arb_gate
read_verilog -formal M100.sv
prep -top bw_mutant_m100
setundef -zero -init

[files]
bw_defs.vh @GOLD_ROOT@/rtl/bw_defs.vh
gold_arb.v @GOLD_ROOT@/rtl/eng/bw_eng_arb.v
gate_arb.v @GATE_ROOT@/rtl/eng/bw_eng_arb.v
M100.sv @GOLD_ROOT@/dv/mutants/equiv/M100.sv
