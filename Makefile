# Bellwort-AUE build and test targets

# Keep the included files' rules from becoming the default goal
.DEFAULT_GOAL := all

include tools/tools.mk
include syn/sizes.mk

SHELL := /bin/bash
BUILD ?= build

# Under a parallel make each simulator build compiles on one job, so that the
# builds and runs share the cores that make was given
ifneq ($(filter -j%,$(MAKEFLAGS)),)
JOBS ?= 1
else
JOBS ?= $(shell nproc)
endif

UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
LINT_TOPS := $(filter-out bw_formal_%,$(sort $(basename $(notdir $(wildcard rtl/bw_*.f)))))

VFLAGS := --cc --exe --build --assert --timing -O2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -CFLAGS "-O1 -std=c++17" -Irtl -j $(JOBS)

.PHONY: all lint test test-unit test-top elab coverage formal mutants mutants-draw synth pnr pnr-full model clean
.PHONY: netlist netlist-top netlist-reset pnr-top
.PHONY: $(addprefix test-unit-,$(UNITS)) $(addprefix lint-,$(LINT_TOPS))

all: lint test elab

# Lint each shipped file list with both linters
lint: $(addprefix lint-,$(LINT_TOPS))

$(addprefix lint-,$(LINT_TOPS)): lint-%:
	@echo "lint $*"
	@verilator --lint-only -Wall -Irtl -f rtl/$*.f --top-module $*
	@slang -q -Irtl -f rtl/$*.f --top $*
	@echo "lint $*: pass"

# Self-checking unit and top-level tests. Every unit and every top-level run is a
# target of its own with its own log, so that `make -j N test` runs them side by
# side; a failing run prints the tail of its log.
test: test-unit test-top model

test-unit: $(addprefix test-unit-,$(UNITS))

$(addprefix test-unit-,$(UNITS)): test-unit-%:
	@echo "build unit $*"
	@mkdir -p $(BUILD)/unit/$*
	@$(SIM_VERILATE) $(VFLAGS) -Mdir $(BUILD)/unit/$* -f rtl/$*.f \
		$(wildcard dv/sva/$*_checker.sv) $(wildcard dv/unit/$*/*.sv) $(wildcard dv/unit/$*/*.cpp) \
		-CFLAGS -I$(CURDIR)/dv/common $(shell cat dv/unit/$*/vflags 2>/dev/null) -o sim \
		> $(BUILD)/unit/$*/build.log 2>&1 || { echo "unit $*: build failed"; tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@[ -s dv/unit/$*/seeds ] || { echo "unit $*: no seeds listed"; exit 1; }
	@for seed in $$(cat dv/unit/$*/seeds); do \
		log=$(BUILD)/unit/$*/seed-$$seed.log; \
		if $(BUILD)/unit/$*/sim +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
			> $$log 2>&1 < /dev/null; then \
			echo "unit $* seed $$seed: pass ($$(tail -1 $$log))"; \
		else \
			echo "unit $* seed $$seed: FAIL, last lines of $$log"; tail -40 $$log; exit 1; \
		fi; \
	done

# Top-level harness, built at the layout size and at full size
SIZE_layout := $(addprefix -G,$(call top_params,layout))
SIZE_full :=
TOP_SOURCES = $(wildcard dv/sva/*.sv) $(wildcard dv/top/*.sv) $(wildcard dv/top/*.cpp) \
	$(filter-out dv/model/test_%.cpp,$(wildcard dv/model/*.cpp))
TOP_SIM ?= $(SIM_VERILATE)
TOP_VFLAGS ?= $(VFLAGS)
TOP_BUILD ?= $(BUILD)/top

$(TOP_BUILD)/%/sim: $(TOP_SOURCES) $(wildcard dv/top/*.h dv/model/*.h) $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f')
	@echo "build top $*"
	@mkdir -p $(TOP_BUILD)/$*
	@$(TOP_SIM) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/$* -f rtl/bw_top.f $(TOP_SOURCES) -CFLAGS -Idv/model -CFLAGS -I$(CURDIR)/dv/model \
		--top-module bw_top $(SIZE_$*) -o sim > $(TOP_BUILD)/$*/build.log 2>&1 || { tail -40 $(TOP_BUILD)/$*/build.log; exit 1; }

# One target per line of the run list (test, size, seed, extra arguments), named
# top-<test>-<size>-<seed>
TOP_LINES := $(shell grep -v '^\#' dv/top/tests.txt | awk 'NF >= 3 {print $$1 "-" $$2 "-" $$3}')
TOP_RUNS := $(addprefix top-,$(TOP_LINES))
.PHONY: $(TOP_RUNS)
$(foreach run,$(TOP_LINES),$(eval top-$(run): $(TOP_BUILD)/$(word 2,$(subst -, ,$(run)))/sim))

test-top: $(TOP_RUNS)
	@[ -n "$(TOP_RUNS)" ] || { echo "test-top: no runs listed"; exit 1; }
	@echo "top: $(words $(TOP_RUNS)) runs done"

# A failing run listed in dv/known_failures.txt is reported and does not stop the suite
$(TOP_RUNS): top-%:
	@set -- $(subst -, ,$*); \
	[ $$# = 3 ] || { echo "top $*: a test name may not hold a dash"; exit 1; }; \
	name=$$1; size=$$2; seed=$$3; \
	rest=$$(awk -v n=$$name -v s=$$size -v d=$$seed \
		'!/^#/ && $$1 == n && $$2 == s && $$3 == d {$$1 = $$2 = $$3 = ""; print}' dv/top/tests.txt); \
	log=$(TOP_BUILD)/$$size/$$name-$$seed.log; \
	listed=no; grep -q "^top $$name $$size $$seed " dv/known_failures.txt && listed=yes; \
	if $(TOP_BUILD)/$$size/sim +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $$rest \
		> $$log 2>&1 < /dev/null; then \
		if [ $$listed = yes ]; then echo "top $$name $$size $$seed passes but is listed as a known failure"; exit 1; fi; \
		echo "top $$name $$size $$seed: pass"; \
	elif [ $$listed = yes ]; then \
		echo "top $$name $$size $$seed: known failure, listed in the known issues"; \
	else \
		echo "top $$name $$size $$seed: FAIL, last lines of $$log"; tail -40 $$log; exit 1; \
	fi

model:
	@mkdir -p $(BUILD)/model
	@g++ -O2 -std=c++17 -Idv/model -o $(BUILD)/model/test_model dv/model/*.cpp && $(BUILD)/model/test_model

# Whole design read by synthesis: no latch, loop, undriven or multiply driven net
elab:
	@echo "elab bw_top"
	@mkdir -p $(BUILD)/elab
	@$(ELAB_CHECK) --top bw_top -f rtl/bw_top.f
	@echo "elab bw_top: pass"

# Planted test bugs, each applied to a copy of the RTL
mutants:
	@dv/mutants/run_mutants.sh $(BUILD)/mutants

mutants-draw:
	@dv/mutants/draw_mutants.sh

# Line and branch coverage of the RTL and the plan's cover points, over the unit and
# top-level tests; its builds and runs share this make's jobs, or take COVERAGE_JOBS.
# The full-size lines of the run list are the test step's own runs, and their cover
# points are counted with the rest
TOP_FULL_RUNS := $(foreach run,$(TOP_RUNS),$(if $(findstring -full-,$(run)),$(run)))
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_MAKE = +@$(MAKE) --no-print-directory -f dv/coverage/coverage.mk \
	$(if $(filter -j%,$(MAKEFLAGS)),,-j$(COVERAGE_JOBS)) BUILD=$(BUILD) LAYOUT_PARAMS="$(SIZE_layout)"
.PHONY: coverage-runs
coverage-runs:
	$(COVERAGE_MAKE) runs
coverage: coverage-runs $(TOP_FULL_RUNS)
	$(COVERAGE_MAKE) FULL_LOGS="$(foreach run,$(TOP_FULL_RUNS),$(TOP_BUILD)/full/$(word 2,$(subst -, ,$(run)))-$(word \
		4,$(subst -, ,$(run))).log)" coverage

# Continuous integration: a step's marker, holding the time it passed, is written only
# once the step passes, so that one keep-going make runs every step on one set of jobs
# and tells which ones failed
CI_STEPS := test coverage formal mutants lint elab
.PHONY: $(addprefix ci-,$(CI_STEPS))
$(addprefix ci-,$(CI_STEPS)): ci-%: %
	@mkdir -p $(BUILD)/ci && date +%s > $(BUILD)/ci/$*.passed

# Every proof job is a target of its own, so a parallel make runs them side by side
FORMAL_JOBS := $(sort $(wildcard formal/*/*.sby))
FORMAL_RUNS := $(addprefix formal-,$(basename $(notdir $(FORMAL_JOBS))))
.PHONY: $(FORMAL_RUNS)

formal: $(FORMAL_RUNS)
	@[ -n "$(FORMAL_RUNS)" ] || { echo "formal: no proof jobs found"; exit 1; }
	@echo "formal: $(words $(FORMAL_RUNS)) jobs done"

# A job listed in dv/known_failures.txt that does not pass is reported and does not
# stop the suite, and a listed job that passes fails it
$(FORMAL_RUNS): formal-%:
	@job=$(filter %/$*.sby,$(FORMAL_JOBS)); \
	echo "=== formal $$job"; \
	mkdir -p $(BUILD)/formal; \
	listed=no; grep -q "^formal $* " dv/known_failures.txt && listed=yes; \
	if (cd $$(dirname $$job) && sby -f -d $(abspath $(BUILD))/formal/$* $*.sby) > $(BUILD)/formal/$*.log 2>&1; then \
		if [ $$listed = yes ]; then echo "formal $* passes but is listed as a known failure"; exit 1; fi; \
		echo "formal $*: pass"; \
	elif [ $$listed = yes ]; then \
		echo "formal $*: known failure, listed in the known issues"; \
	else \
		tail -30 $(BUILD)/formal/$*.log; echo "formal $*: fail"; exit 1; \
	fi

# Planted faults of the proofs, each applied to a copy of the sources and expected to
# make its job fail; FAULT_JOBS names some order store jobs, else every row runs
.PHONY: formal-faults formal-faults-ost formal-faults-oid formal-faults-bmp formal-faults-arb
formal-faults: formal-faults-ost formal-faults-oid formal-faults-bmp formal-faults-arb

formal-faults-ost:
	@formal/plant_faults.sh formal/ost/faults.tsv $(BUILD)/formal-faults/ost $(FAULT_JOBS)

formal-faults-oid:
	@formal/plant_faults.sh formal/oid/faults.tsv $(BUILD)/formal-faults/oid

formal-faults-bmp:
	@formal/plant_faults.sh formal/bmp/faults.tsv $(BUILD)/formal-faults/bmp

formal-faults-arb:
	@formal/plant_faults.sh formal/arb/faults.tsv $(BUILD)/formal-faults/arb

synth:
	@mkdir -p $(BUILD)/synth
	@$(SYNTH_RUN) $(SYNTH_SCRIPT) $(CURDIR) $(BUILD)/synth full $(call top_params,full)

# Layout size unit by unit, or with SIZE=full the largest arrays at full size
SIZE ?= layout
pnr:
	@$(MAKE) --no-print-directory -C syn -f pnr.mk PNR_EXE=$(PNR_EXE) SIZE=$(SIZE) \
		BUILD=$(abspath $(BUILD))/pnr$(if $(filter-out layout,$(SIZE)),-$(SIZE))

pnr-full:
	@$(MAKE) --no-print-directory pnr SIZE=full

# The whole top at the layout size as one run of the flow
pnr-top:
	@$(MAKE) --no-print-directory pnr UNITS=bw_top

# Synthesized netlist of the whole top at the layout size, the one the layout flow
# starts from. It runs the top-level harness without the white-box parts (RAM write
# taps, bound unit checkers), which have nothing to attach to in a netlist, and
# leaves reset from unknown state with every control output known.
NETLIST_BUILD := $(BUILD)/netlist
NETLIST := $(NETLIST_BUILD)/synth/bw_top.v
NETLIST_TESTS ?= smoke random
NETLIST_RECORDS ?= 10000
NETLIST_RESET_CYCLES ?= 1
NETLIST_MACROS := $(wildcard syn/models/*.v)
NETLIST_HARNESS := dv/netlist/bw_top_port_checker.sv dv/sva/bw_axis_checker.sv dv/sva/bw_apb_checker.sv \
	$(filter-out dv/top/tb_ram_tap.cpp,$(wildcard dv/top/*.cpp)) $(filter-out dv/model/test_%.cpp,$(wildcard dv/model/*.cpp))

netlist: netlist-top netlist-reset

$(NETLIST): $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f') syn/unit.sdc tools/synth_unit.tcl
	@echo "netlist: synthesis of bw_top at the layout size"
	@rm -rf $(NETLIST_BUILD)/synth && mkdir -p $(NETLIST_BUILD)/synth
	@$(SYNTH_RUN) tools/synth_unit.tcl $(CURDIR) $(NETLIST_BUILD)/synth bw_top rtl/bw_top.f syn/unit.sdc \
		$(call top_params,layout) > $(NETLIST_BUILD)/synth.log 2>&1 \
		|| { tail -20 $(NETLIST_BUILD)/synth.log; echo "netlist: synthesis failed"; exit 1; }
	@[ -s $@ ] || { echo "netlist: synthesis wrote no netlist"; exit 1; }
	@echo "netlist: $$(grep -c '_ASAP7_75t_R ' $@) cells"

$(NETLIST_BUILD)/top/sim: $(NETLIST) $(NETLIST_MACROS) $(NETLIST_HARNESS) $(wildcard dv/top/*.h dv/model/*.h)
	@echo "netlist: build the top-level harness on the netlist"
	@mkdir -p $(NETLIST_BUILD)/top
	@$(SIM_VERILATE) $(VFLAGS) -Mdir $(NETLIST_BUILD)/top $(NETLIST) $(NETLIST_MACROS) $(NETLIST_CELLS_VERILATE) \
		$(NETLIST_HARNESS) -CFLAGS -I$(CURDIR)/dv/top -CFLAGS -I$(CURDIR)/dv/model --top-module bw_top -o sim \
		> $(NETLIST_BUILD)/top/build.log 2>&1 || { tail -40 $(NETLIST_BUILD)/top/build.log; exit 1; }

netlist-top: $(NETLIST_BUILD)/top/sim
	@for name in $(NETLIST_TESTS); do \
		log=$(NETLIST_BUILD)/top/$$name.log; \
		if BW_RECORDS=$(NETLIST_RECORDS) $(NETLIST_BUILD)/top/sim +test=$$name +seed=1 +verilator+rand+reset+2 \
			+verilator+seed+1 > $$log 2>&1 < /dev/null; then \
			grep -q "^test $$name passed" $$log || { echo "netlist top $$name: FAIL, no result line"; exit 1; }; \
			echo "netlist top $$name: pass, $$(grep "^test $$name passed" $$log)"; \
		else \
			echo "netlist top $$name: FAIL, last lines of $$log"; tail -40 $$log; exit 1; \
		fi; \
	done

netlist-reset: $(NETLIST) $(NETLIST_MACROS) dv/netlist/tb_reset_x.sv
	@echo "netlist: reset from unknown state"
	@mkdir -p $(NETLIST_BUILD)/reset
	@$(call SIM_X,tb_reset_x) dv/netlist/tb_reset_x.sv $(NETLIST) $(NETLIST_MACROS) $(NETLIST_CELLS_X) \
		+reset_cycles=$(NETLIST_RESET_CYCLES) > $(NETLIST_BUILD)/reset/run.log 2>&1 \
		|| { tail -30 $(NETLIST_BUILD)/reset/run.log; echo "netlist reset: FAIL"; exit 1; }
	@grep -q "every control output known" $(NETLIST_BUILD)/reset/run.log \
		|| { tail -30 $(NETLIST_BUILD)/reset/run.log; echo "netlist reset: FAIL, no result line"; exit 1; }
	@grep "reset from unknown state" $(NETLIST_BUILD)/reset/run.log
	@echo "netlist reset: pass"

clean:
	rm -rf $(BUILD)
