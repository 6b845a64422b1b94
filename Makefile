# Bellwort-AUE build and test targets

include tools/tools.mk

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
LINT_TOPS := $(sort $(basename $(notdir $(wildcard rtl/bw_*.f))))

VFLAGS := --cc --exe --build --assert --timing -O2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -CFLAGS "-O1 -std=c++17" -Irtl -j $(JOBS)

.PHONY: all lint test test-unit test-top elab coverage formal mutants mutants-draw synth pnr model clean
.PHONY: $(addprefix test-unit-,$(UNITS)) $(addprefix lint-,$(LINT_TOPS))

all: lint test elab

# Lint each shipped file list with both linters
lint: $(addprefix lint-,$(LINT_TOPS))

lint-%:
	@echo "lint $*"
	@verilator --lint-only -Wall -Irtl -f rtl/$*.f --top-module $*
	@slang -q -Irtl -f rtl/$*.f --top $* 

# Self-checking unit and top-level tests
test: test-unit test-top

test-unit: $(addprefix test-unit-,$(UNITS))

test-unit-%:
	@echo "=== unit $*"
	@mkdir -p $(BUILD)/unit/$*
	@$(SIM_VERILATE) $(VFLAGS) -Mdir $(BUILD)/unit/$* -f rtl/$*.f \
		$(wildcard dv/sva/$*_checker.sv) $(wildcard dv/unit/$*/*.sv) $(wildcard dv/unit/$*/*.cpp) \
		$(shell cat dv/unit/$*/vflags 2>/dev/null) -o sim > $(BUILD)/unit/$*/build.log 2>&1 \
		|| { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@for seed in $$(cat dv/unit/$*/seeds); do \
		echo "--- unit $* seed $$seed"; \
		$(BUILD)/unit/$*/sim +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

test-top:
	@$(MAKE) --no-print-directory -f dv/top/top.mk SIM="$(SIM_VERILATE)" VFLAGS='$(VFLAGS)' BUILD=$(BUILD) run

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

coverage:
	@$(MAKE) --no-print-directory -f dv/top/top.mk SIM=verilator VFLAGS='$(VFLAGS) --coverage-line --coverage-branch' BUILD=$(BUILD)/coverage run
	@verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/*.dat | tail -5

formal:
	@for job in $$(ls formal/*/*.sby 2>/dev/null); do \
		echo "=== formal $$job"; (cd $$(dirname $$job) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$(basename $$job .sby) $$(basename $$job)) || exit 1; \
	done

synth:
	@mkdir -p $(BUILD)/synth
	@$(SYNTH_RUN) $(SYNTH_SCRIPT) $(CURDIR) $(BUILD)/synth full

pnr:
	@$(MAKE) --no-print-directory -C syn -f pnr.mk PNR_EXE=$(PNR_EXE) BUILD=$(CURDIR)/$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
