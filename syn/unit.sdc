# Timing constraints of one unit as its own top
# The ASAP7 libraries count time in picoseconds.

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares one edge with itself, so the cycle jitter in the setup figure
# does not apply; what remains is skew estimation error
set_clock_uncertainty -hold 20 [get_clocks clk]

# Time the ports against the registers of the neighbouring units. Their clock
# arrives through a tree of their own, so the virtual clock carries that tree's
# insertion delay as source latency; an ideal port clock would ask for hundreds
# of picoseconds of hold padding on every input.
create_clock -name clk_io -period $clk_period
set_clock_latency -source 150 [get_clocks clk_io]
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 20 [get_clocks clk_io]

# Take every input but the clock from a register of the neighbouring unit
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max 600 $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs

# Send every output to a register of the neighbouring unit
set_output_delay -clock clk_io -max 600 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

set_load 2 [all_outputs]
