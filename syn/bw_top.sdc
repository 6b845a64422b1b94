# Timing constraints of bw_top
# The ASAP7 libraries count time in picoseconds.

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set clk_port [get_ports clk]
set data_inputs [delete_from_list [all_inputs] $clk_port]

# Ingress, APB and time of day come from registers in the neighbouring blocks
set_input_delay -clock clk -max 600 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs

# Egress, APB read data and the interrupt go to registers in the neighbouring blocks
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

set_load 2 [all_outputs]
