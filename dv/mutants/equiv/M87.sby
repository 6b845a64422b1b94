# Miter of the front stage and its mutated copy from reset. The order-ID table takes
# the reserve flag into its pipeline with the command and reads it only for a lookup,
# so the flag is compared only while a lookup is requested.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv bw_op_fifo.v bw_fifo.v
read_verilog -sv gold_front.v
rename bw_ost_front bw_ost_front_gold
read_verilog -sv gate_front.v
rename bw_ost_front bw_ost_front_gate
read_verilog -formal M87.sv
prep -top bw_mutant_m87

[files]
bw_defs.vh @GOLD_ROOT@/rtl/bw_defs.vh
bw_op_fifo.v @GOLD_ROOT@/rtl/common/bw_op_fifo.v
bw_fifo.v @GOLD_ROOT@/rtl/common/bw_fifo.v
gold_front.v @GOLD_ROOT@/rtl/eng/bw_ost_front.v
gate_front.v @GATE_ROOT@/rtl/eng/bw_ost_front.v
M87.sv @GOLD_ROOT@/dv/mutants/equiv/M87.sv
