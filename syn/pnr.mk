# Place and route of every unit at the layout size, or of the largest arrays at full size
# Called from the top-level Makefile with BUILD and PNR_EXE set.

SHELL := /bin/bash
THIS_MAKEFILE := $(abspath $(firstword $(MAKEFILE_LIST)))
ROOT := $(abspath ..)
SYN := $(ROOT)/syn
BUILD ?= $(ROOT)/build/pnr

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/pnr_unit.mk
.DEFAULT_GOAL := all

# Units in the order they are run, smallest first. The book engine is past the
# cell limit for one run, so its arbiter and storage units are run apart. At full
# size only the largest storage arrays are placed: the order store's static
# fields through the RAM wrapper alone, and the order-ID table with its eight ways.
SIZE ?= layout
UNITS_layout := bw_egr bw_csr bw_ing bw_eng_arb bw_agg bw_alc bw_bmp bw_unx bw_ind bw_oid bw_lvl bw_ost bw_prc bw_ctl
UNITS_full := bw_ram_sp bw_oid
UNITS ?= $(UNITS_$(SIZE))
PNR_JOBS ?= 2
NUM_CORES ?= $(shell nproc)

include $(SYN)/sizes.mk
ifeq ($(filter $(SIZE),$(SIZE_NAMES)),)
$(error SIZE must be one of: $(SIZE_NAMES))
endif

# Parameters of each unit, as bw_top gives them at the chosen size
INSTRUMENTS := NUM_INSTRUMENTS=$($(SIZE)_INSTRUMENTS)
ORDERS := NUM_ORDERS=$($(SIZE)_ORDERS) ORDER_W=$($(SIZE)_ORDER_W)
LEVELS := NUM_LEVELS=$($(SIZE)_LEVELS)
OID_SIZE := OID_BUCKETS=$($(SIZE)_OID_BUCKETS) OID_BUCKET_W=$($(SIZE)_OID_BUCKET_W)
LVL_SIZE := LVL_BUCKETS=$($(SIZE)_LVL_BUCKETS) LVL_BUCKET_W=$($(SIZE)_LVL_BUCKET_W)

PARAMS_bw_ing := $(INSTRUMENTS)
PARAMS_bw_prc := $(INSTRUMENTS)
PARAMS_bw_ctl := $(INSTRUMENTS) HOLD_DEPTH=$($(SIZE)_HOLD_DEPTH)
PARAMS_bw_unx := $(INSTRUMENTS)
PARAMS_bw_alc := $(INSTRUMENTS)
PARAMS_bw_ind := $(INSTRUMENTS)
PARAMS_bw_egr :=
PARAMS_bw_csr := $(INSTRUMENTS) ORDERS_LOG2=$($(SIZE)_ORDER_W) LEVELS_LOG2=$($(SIZE)_LEVEL_W)
PARAMS_bw_eng := $(INSTRUMENTS) $(ORDERS) $(LEVELS) $(OID_SIZE) $(LVL_SIZE)
PARAMS_bw_eng_arb :=
PARAMS_bw_ost := $(INSTRUMENTS) $(ORDERS)
PARAMS_bw_oid := $(OID_SIZE)
PARAMS_bw_lvl := $(INSTRUMENTS) $(LEVELS) $(LVL_SIZE)
PARAMS_bw_bmp := $(INSTRUMENTS)
PARAMS_bw_agg := $(INSTRUMENTS)
PARAMS_bw_top := $(call top_params,$(SIZE))

# The static order fields (price, tick, place, type, side, instrument, client
# order ID, session and class) are the order store's widest array
ORDER_STATIC_W := 156
PARAMS_bw_ram_sp := DEPTH=$($(SIZE)_ORDERS) WIDTH=$(ORDER_STATIC_W) ADDR_W=$($(SIZE)_ORDER_W)

# Units without a file list of their own take the engine's
file_list = $(if $(wildcard $(ROOT)/rtl/$(1).f),rtl/$(1).f,rtl/bw_eng.f)

RTL_SOURCES := $(shell find $(ROOT)/rtl -name '*.v' -o -name '*.vh' -o -name '*.f')
FLOW_INPUTS := $(SYN)/config.mk $(SYN)/macro_offsets.tcl $(SYN)/unit.sdc $(SYN)/unit_report.tcl

# Run the stock flow with the router executable, outside this make's own flags
FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN)/config.mk UNIT=$(1) UNIT_BUILD=$(BUILD)/$(1) \
	WORK_HOME=$(BUILD)/$(1)/flow OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) $(PNR_UNIT_ARGS_$(1))

.PHONY: all rows table clean
.DELETE_ON_ERROR:
.SECONDARY:

all:
	@$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) -j $(PNR_JOBS) rows
	@$(MAKE) --no-print-directory -f $(THIS_MAKEFILE) table

rows: $(foreach unit,$(UNITS),$(BUILD)/$(unit)/row.json)

table:
	@python3 $(SYN)/pnr_table.py table $(foreach unit,$(UNITS),$(BUILD)/$(unit)/row.json)

# Synthesize one unit and write its equivalence reference
$(BUILD)/%/synth/netlist.done: $(RTL_SOURCES) $(SYN)/unit.sdc $(ROOT)/tools/synth_unit.tcl
	@echo "pnr $*: synthesis"
	@rm -rf $(BUILD)/$*/synth && mkdir -p $(BUILD)/$*/synth
	@cd $(ROOT) && $(SYNTH_RUN) tools/synth_unit.tcl $(ROOT) $(BUILD)/$*/synth $* $(call file_list,$*) \
		$(SYN)/unit.sdc $(PARAMS_$*) > $(BUILD)/$*/synth/synth.log 2>&1; \
		echo $$? > $(BUILD)/$*/synth/status
	@touch $@

# Place and route one unit; every step leaves its exit status
$(BUILD)/%/flow.status: $(BUILD)/%/synth/netlist.done $(SYN)/config.mk $(SYN)/macro_offsets.tcl $(SYN)/unit.sdc \
		$(ROOT)/tools/pnr_unit.mk
	@rm -rf $(BUILD)/$*/flow
	@if [ "$$(cat $(BUILD)/$*/synth/status)" = 0 ]; then \
		echo "pnr $*: place and route"; \
		$(call FLOW,$*) > $(BUILD)/$*/flow.log 2>&1; \
		echo $$? > $@; \
	else \
		echo "synthesis failed" > $@; \
	fi

# Report slack at each corner and count unrouted nets
$(BUILD)/%/report.status: $(BUILD)/%/flow.status $(SYN)/unit_report.tcl
	@rm -f $(BUILD)/$*/figures.txt
	@if [ -f $(BUILD)/$*/flow/results/asap7/$*/base/6_final.odb ]; then \
		echo "pnr $*: corner report"; \
		$(call FLOW,$*) run RUN_SCRIPT=$(SYN)/unit_report.tcl RUN_LOG_NAME_STEM=7_unit_report \
			UNIT_FIGURES=$(BUILD)/$*/figures.txt > $(BUILD)/$*/report.log 2>&1; \
		echo $$? > $@; \
	else \
		echo "no routed design" > $@; \
	fi

# Prove the routed netlist equal to the RTL
$(BUILD)/%/eq.status: $(BUILD)/%/flow.status $(ROOT)/tools/eq_unit.sh
	@if [ -f $(BUILD)/$*/flow/results/asap7/$*/base/6_final.v ]; then \
		echo "pnr $*: equivalence"; \
		$(ROOT)/tools/eq_unit.sh $* $(BUILD)/$*/synth $(BUILD)/$*/flow/results/asap7/$*/base/6_final.v \
			$(BUILD)/$*/eq > $(BUILD)/$*/eq.log 2>&1; \
		echo $$? > $@; \
	else \
		echo "no routed netlist" > $@; \
	fi

$(BUILD)/%/row.json: $(BUILD)/%/flow.status $(BUILD)/%/report.status $(BUILD)/%/eq.status $(SYN)/pnr_table.py
	@python3 $(SYN)/pnr_table.py row $* $(BUILD)/$* > $@

clean:
	rm -rf $(BUILD)
