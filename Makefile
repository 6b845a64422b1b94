# Bellwort-AUE build and test targets

include tools/tools.mk

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
LINT_TOPS := $(filter-out bw_formal_%,$(sort $(basename $(notdir $(wildcard rtl/bw_*.f)))))

VFLAGS := --cc --exe --build --assert --timing -O2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -CFLAGS "-O1 -std=c++17" -Irtl -j $(JOBS)

.PHONY: all lint test test-unit test-top elab coverage formal mutants mutants-draw synth pnr model clean
.PHONY: $(addprefix test-unit-,$(UNITS)) $(addprefix lint-,$(LINT_TOPS))

all: lint test elab

# Lint each shipped file list with both linters
lint: $(addprefix lint-,$(LINT_TOPS))

$(addprefix lint-,$(LINT_TOPS)): lint-%:
	@echo "lint $*"
	@verilator --lint-only -Wall -Irtl -f rtl/$*.f --top-module $*
	@slang -q -Irtl -f rtl/$*.f --top $* 

# Self-checking unit and top-level tests
test: test-unit test-top model

test-unit: $(addprefix test-unit-,$(UNITS))

$(addprefix test-unit-,$(UNITS)): test-unit-%:
	@echo "=== unit $*"
	@mkdir -p $(BUILD)/unit/$*
	@$(SIM_VERILATE) $(VFLAGS) -Mdir $(BUILD)/unit/$* -f rtl/$*.f \
		$(wildcard dv/sva/$*_checker.sv) $(wildcard dv/unit/$*/*.sv) $(wildcard dv/unit/$*/*.cpp) \
		$(shell cat dv/unit/$*/vflags 2>/dev/null) -o sim > $(BUILD)/unit/$*/build.log 2>&1 \
		|| { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@[ -s dv/unit/$*/seeds ] || { echo "unit $*: no seeds listed"; exit 1; }
	@for seed in $$(cat dv/unit/$*/seeds); do \
		echo "--- unit $* seed $$seed"; \
		$(BUILD)/unit/$*/sim +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

# Top-level harness, built at the layout size and at full size
SIZE_layout := -GNUM_INSTRUMENTS=16 -GNUM_ORDERS=2048 -GNUM_LEVELS=1024 -GOID_BUCKETS=512 -GLVL_BUCKETS=512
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

# A failing run listed in dv/known_failures.txt is reported and does not stop the suite
test-top: $(TOP_BUILD)/layout/sim $(TOP_BUILD)/full/sim
	@grep -v '^#' dv/top/tests.txt | while read -r name size seed rest; do \
		[ -n "$$name" ] || continue; \
		echo "--- top $$name size $$size seed $$seed"; \
		if $(TOP_BUILD)/$$size/sim +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $$rest; then \
			if grep -q "^top $$name $$size $$seed " dv/known_failures.txt; then \
				echo "top $$name passes but is listed as a known failure"; exit 1; fi; \
		elif grep -q "^top $$name $$size $$seed " dv/known_failures.txt; then \
			echo "top $$name: known failure, listed in the known issues"; \
		else exit 1; fi; \
	done

model:
	@mkdir -p $(BUILD)/model
	@g++ -O2 -std=c++17 -Idv/model -o $(BUILD)/model/test_model dv/model/*.cpp && $(BUILD)/model/test_model

# Whole design read by synthesis: no latch, loop, undriven or multiply driven net
elab:
	@echo "elab bw_top"
	@mkdir -p $(BUILD)/elab
	@$(ELAB_CHECK) --top bw_top -f rtl/bw_top.f

# Planted test bugs, each applied to a copy of the RTL
mutants:
	@dv/mutants/run_mutants.sh $(BUILD)/mutants

mutants-draw:
	@dv/mutants/draw_mutants.sh

# Line and branch coverage of the RTL over the unit and top-level tests
coverage:
	@LAYOUT_PARAMS="$(SIZE_layout)" dv/coverage/run_coverage.sh $(BUILD)/coverage

formal:
	@ls formal/*/*.sby > /dev/null 2>&1 || { echo "formal: no proof jobs found"; exit 1; }
	@for job in $$(ls formal/*/*.sby); do \
		echo "=== formal $$job"; (cd $$(dirname $$job) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$(basename $$job .sby) $$(basename $$job)) || exit 1; \
	done

synth:
	@mkdir -p $(BUILD)/synth
	@$(SYNTH_RUN) $(SYNTH_SCRIPT) $(CURDIR) $(BUILD)/synth full

pnr:
	@$(MAKE) --no-print-directory -C syn -f pnr.mk PNR_EXE=$(PNR_EXE) BUILD=$(CURDIR)/$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
