# Fumitory-MCC build, lint and test entry points
SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= 2

RTL_F := rtl/fm.f
LINT_WAIVERS := lint/verilator_waivers.vlt
BUILDS := large small
build_param_large :=
build_param_small := -GSMALL=1
slang_param_large :=
slang_param_small := -G SMALL=1

TEST_TARGETS :=

.PHONY: all ci ci-static ci-dynamic mutants lint elab test model synth pnr clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# The test command of the README, run by continuous integration. The static
# checks and the simulations share no outputs, so they run side by side.
ci:
	$(MAKE) -j2 --output-sync=recurse ci-static ci-dynamic

ci-static:
	$(MAKE) -j1 lint elab

ci-dynamic:
	$(MAKE) -j1 test mutants

include $(sort $(wildcard mk/*.mk))

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -F $(RTL_F) --top-module fm_top $(build_param_$*)
	slang --quiet -F $(RTL_F) --top fm_top $(slang_param_$*)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -F $(RTL_F) --top fm_top --keep-hierarchy $(slang_param_$*); script syn/elab_checks.ys"

test: $(TEST_TARGETS)
	@echo "test: all $(words $(TEST_TARGETS)) suites passed"

clean:
	rm -rf $(BUILD)

# One-line RTL faults of the units whose own tests pass, from the committed table
MUTANT_UNITS ?= core router memtile tcdm nlu dma ebp icache vector
mutants:
	@if [ -z "$(MUTANT_UNITS)" ]; then echo "mutants: no unit enabled"; exit 1; fi
	$(PYTHON) dv/scripts/mutants.py run --build $(BUILD) --jobs $(JOBS) $(MUTANT_UNITS)
