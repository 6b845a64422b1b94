# Project tool commands

# Simulator front end; it takes Verilator's options and C++ harnesses
SIM_VERILATE ?= poppy verilate

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK = gatesyn lint --rules chip --no-latches

# Synthesis
SYNTH_RUN = gatesyn
SYNTH_SCRIPT = tools/synth.tcl

# Router: the stock flow scripts run with this executable
PNR_EXE ?= /usr/local/bin/laypnr

# Equivalence
EQ_RUN = eqcheck

TOOL_VERSIONS = gatesyn --version; laypnr -version; poppy --version; eqcheck --version
tool-versions:
	@$(TOOL_VERSIONS)

# Netlist simulation with the ASAP7 cell models. The two-state build takes the
# platform's flop rewrite in place of the kit's sequential cells, because the
# verilate front end runs no UDP table; the four-state run takes the kit's own.
ASAP7_CELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS_VERILATE = $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_CELL_MODELS)/asap7sc7p5t_$(group)_RVT_TT_*.v)) \
	$(ASAP7_CELL_MODELS)/dff.v $(ASAP7_CELL_MODELS)/empty.v
NETLIST_CELLS_X = $(foreach group,AO INVBUF OA SIMPLE SEQ,$(wildcard $(ASAP7_CELL_MODELS)/asap7sc7p5t_$(group)_RVT_TT_*.v)) \
	$(ASAP7_CELL_MODELS)/empty.v

# Four-state simulation from unknown values, with cell delays and timing checks
# off; the argument names the testbench top
SIM_X = poppy sim -nospecify --top $(1)
