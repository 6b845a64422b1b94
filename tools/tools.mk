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
