# Layout settings for one unit at the layout size
# UNIT names the top module and UNIT_BUILD its build folder; syn/pnr.mk sets both.

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Take the netlist of the unit synthesis as it is
export SYNTH_NETLIST_FILES = $(UNIT_BUILD)/synth/$(UNIT).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))unit.sdc

# Time setup at the slow corner and hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add the macros behind the RAM tiles
MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Put each register file macro at an offset where its edge pins route clean
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_offsets.tcl

# Size the core from the cell area
export CORE_UTILIZATION ?= 40
ifeq ($(UNIT),bw_eng_arb)
# Give the arbiter a die whose edges hold its 1,803 pins
export CORE_UTILIZATION = 5
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Repair hold at the fast corner with a little margin
export HOLD_SLACK_MARGIN = 10
ifneq ($(filter bw_ctl bw_top,$(UNIT)),)
# Repair the hold of the phase control and of the whole top with more margin.
# With 10 ps the routed phase control missed best-corner hold by 0.8 ps, and the
# routed whole top missed it by up to 11 ps at both corners (time of day and
# ingress stamp registers, egress data), because detailed routing moved paths
# that the repair had left just inside its margin.
export HOLD_SLACK_MARGIN = 30
endif
export TNS_END_PERCENT = 100
