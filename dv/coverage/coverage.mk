# Coverage builds, runs and reports

# Every build and run is a target of its own, so that the make that calls this file
# shares its jobs among them, and the simulator's own compile step joins those jobs.
# The Makefile passes BUILD, the layout size parameters and the logs of the full-size
# runs, whose cover points are counted with those of the layout-size runs.

SHELL := /bin/bash
BUILD ?= build
COV := $(abspath $(BUILD))/coverage
LAYOUT_PARAMS ?= $(error LAYOUT_PARAMS must come from the Makefile)

COV_FLAGS := --cc --exe --assert --timing -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	--x-initial unique -CFLAGS -std=c++17 -Irtl --coverage-line
UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_SOURCES := $(wildcard dv/sva/*.sv) $(wildcard dv/top/*.sv) $(wildcard dv/top/*.cpp) \
	$(filter-out dv/model/test_%.cpp,$(wildcard dv/model/*.cpp))

.PHONY: coverage runs force
force:

# Verilate into a folder, then compile there on whatever jobs this make has free. The
# model's run-time code and the testbench take -O1, while the code run once at start-up
# takes -O0: with coverage its point tables make single functions of over ten thousand
# calls, which took the compiler most of an hour at -O1 on a loaded machine
define cov_build
mkdir -p $(1)
verilator $(COV_FLAGS) -Mdir $(1) $(2) -o sim > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }
$(MAKE) --no-print-directory -C $(1) -f $$(cd $(1) && ls V*.mk | grep -v '_classes\.mk$$') \
	OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0 >> $(1)/build.log 2>&1 \
	|| { tail -40 $(1)/build.log; exit 1; }
endef

$(COV)/unit/%/sim: force
	@echo "coverage build $*"
	+@$(call cov_build,$(@D),-f rtl/$*.f $(wildcard dv/sva/$*_checker.sv) $(sort $(wildcard dv/unit/$*/*.sv \
		dv/unit/$*/*.cpp)) -CFLAGS -I$(CURDIR)/dv/common $(shell cat dv/unit/$*/vflags 2>/dev/null))

$(COV)/top/sim: force
	@echo "coverage build top"
	+@$(call cov_build,$(@D),-f rtl/bw_top.f $(TOP_SOURCES) -CFLAGS -I$(CURDIR)/dv/model --top-module bw_top \
		$(LAYOUT_PARAMS))

# One run per unit seed and per layout-size line of the run list. A run is repeated
# when its simulator changed, and the longest top-level runs of the last measured
# coverage run start first
define unit_run
$(COV)/run/unit_$(1)_$(2)/status: $(COV)/unit/$(1)/sim
	@dv/coverage/run_one.sh $(COV) "unit $(1) unit $(2)" unit_$(1)_$(2) $(COV)/unit/$(1)/sim \
		+seed=$(2) +verilator+rand+reset+2 +verilator+seed+$(2)
endef

define top_run
$(COV)/run/top_$(1)_$(2)/status: $(COV)/top/sim
	@dv/coverage/run_one.sh $(COV) "top $(1) layout $(2)" top_$(1)_$(2) $(COV)/top/sim +test=$(1) +seed=$(2) \
		+cases=$(CURDIR)/dv/tests/cases +verilator+rand+reset+2 +verilator+seed+$(2) $(3)
endef

UNIT_NAMES := $(foreach unit,$(UNITS),$(addprefix unit_$(unit)_,$(shell cat dv/unit/$(unit)/seeds)))
$(foreach unit,$(UNITS),$(foreach seed,$(shell cat dv/unit/$(unit)/seeds),$(eval $(call unit_run,$(unit),$(seed)))))

TOP_LINES := $(shell awk '!/^\#/ && NF >= 3 && $$2 == "layout" {print $$1 "-" $$3}' dv/top/tests.txt)
TOP_ORDER := $(shell python3 dv/coverage/order_runs.py dv/coverage/run_seconds.txt $(TOP_LINES))
TOP_NAMES := $(foreach line,$(TOP_ORDER),top_$(subst -,_,$(line)))
$(foreach line,$(TOP_ORDER),$(eval $(call top_run,$(word 1,$(subst -, ,$(line))),$(word 2,$(subst -, ,$(line))),$(shell \
	awk -v n=$(word 1,$(subst -, ,$(line))) -v d=$(word 2,$(subst -, ,$(line))) \
	'!/^\#/ && $$1 == n && $$2 == "layout" && $$3 == d {$$1 = $$2 = $$3 = ""; print}' dv/top/tests.txt))))

runs: $(COV)/top/sim $(foreach name,$(TOP_NAMES) $(UNIT_NAMES),$(COV)/run/$(name)/status)

coverage: runs
	@FULL_LOGS="$(FULL_LOGS)" dv/coverage/report.sh $(COV) $(TOP_NAMES) $(UNIT_NAMES)
