# Miter of the bitmap walker and its mutated copy from reset; both copies power up in the
# same state, so the registers that reset leaves alone start at zero in each
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv gold_walker.v
rename bw_bmp_walker bw_bmp_walker_gold
read_verilog -sv gate_walker.v
rename bw_bmp_walker bw_bmp_walker_gate
read_verilog -formal M20.sv
prep -top bw_mutant_m20
setundef -zero -init

[files]
bw_defs.vh @GOLD_ROOT@/rtl/bw_defs.vh
gold_walker.v @GOLD_ROOT@/rtl/bmp/bw_bmp_walker.v
gate_walker.v @GATE_ROOT@/rtl/bmp/bw_bmp_walker.v
M20.sv @GOLD_ROOT@/dv/mutants/equiv/M20.sv
