# Proof on the mutated allocation walker from reset: its level request stays low until
# lookup_open_reg is first loaded after reset, which is the only time the two copies differ
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv bw_fifo.v
read_verilog -sv gate_walker.v
rename bw_alc_walker bw_alc_walker_gate
read_verilog -formal M95.sv
prep -top bw_mutant_m95
setundef -zero -init

[files]
bw_defs.vh @GOLD_ROOT@/rtl/bw_defs.vh
bw_fifo.v @GOLD_ROOT@/rtl/common/bw_fifo.v
gate_walker.v @GATE_ROOT@/rtl/alc/bw_alc_walker.v
M95.sv @GOLD_ROOT@/dv/mutants/equiv/M95.sv
