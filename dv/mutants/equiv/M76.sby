# Miter of the head stage and its mutated copy from reset, comparing each data output
# only in the cycles in which the allocation unit takes it
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv gold_head.v
rename bw_alc_head bw_alc_head_gold
read_verilog -sv gate_head.v
rename bw_alc_head bw_alc_head_gate
read_verilog -formal head_miter.sv
prep -top bw_mutant_head

[files]
bw_defs.vh @GOLD_ROOT@/rtl/bw_defs.vh
gold_head.v @GOLD_ROOT@/rtl/alc/bw_alc_head.v
gate_head.v @GATE_ROOT@/rtl/alc/bw_alc_head.v
head_miter.sv @GOLD_ROOT@/dv/mutants/equiv/head_miter.sv
