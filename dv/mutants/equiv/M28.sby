# Miter of the scan pick and its mutated copy from reset, under the scan's rule that
# every job offers a candidate before its decision
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv gold_pick.v
rename bw_unx_pick bw_unx_pick_gold
read_verilog -sv gate_pick.v
rename bw_unx_pick bw_unx_pick_gate
read_verilog -formal M28.sv
prep -top bw_mutant_m28

[files]
bw_defs.vh @GOLD_ROOT@/rtl/bw_defs.vh
gold_pick.v @GOLD_ROOT@/rtl/unx/bw_unx_pick.v
gate_pick.v @GATE_ROOT@/rtl/unx/bw_unx_pick.v
M28.sv @GOLD_ROOT@/dv/mutants/equiv/M28.sv
