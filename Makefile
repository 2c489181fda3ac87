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

# Compiler cache
# Mutant copies inherit these, so a mutant recompiles only the files its
# fault touches. The base folder makes paths inside the tree relative.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1

# Coverage
# Every simulation model is built with line, branch and cover-point coverage,
# and every run of make test writes its data file under $(COVERAGE_DATA),
# which make coverage merges. COVERAGE=0 builds the models without it.
COVERAGE ?= 1
VERILATOR_COVERAGE := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVERAGE_DATA := $(BUILD)/coverage/data
coverage_file = +verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat

# Every Verilator rule writes the model first and then compiles it with a
# recursive make, instead of --build, so that the compile takes its jobs
# from this make's job server rather than starting a fixed number of its own.
VERILATOR_BINARY := --main --exe --timing $(VERILATOR_COVERAGE)

# The models compile at -O1 instead of Verilator's default -Os, which halves
# the compile time and runs the unit tests as fast. Models that pass their own
# optimisation level in -CFLAGS keep it.
VERILATOR_MAKEFLAGS = OBJCACHE=$(CCACHE) OPT_FAST=-O1 OPT_GLOBAL=-O1

.PHONY: all ci mutants lint elab test model synth pnr clean $(addprefix lint-,$(BUILDS)) \
	$(addprefix elab-,$(BUILDS)) FORCE

all: lint elab test

include $(sort $(wildcard mk/*.mk))

# test-refmodel builds every program in a make of its own. The suites that
# share some of those programs wait for it, so that no two makes write one file.
ifndef REFMODEL_SW
$(filter $(SW_ELFS),$(CORE_ELFS) $(TOP_PROGRAMS)): | $(REFMODEL_BUILD)/sw.status
endif

lint: $(addprefix lint-,$(BUILDS))

# The closing lines of lint and elab are printed only when every step passed
$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -F $(RTL_F) --top-module fm_top $(build_param_$*)
	slang --quiet -F $(RTL_F) --top fm_top $(slang_param_$*)
	@echo "lint-$*: 1 passed, 0 failed"

elab: $(addprefix elab-,$(BUILDS))

# Every module is checked on both builds. The flattened design, which adds
# loops and drivers across module boundaries, is checked on the small build
# only, because flattening the large one costs about 20 CPU-minutes in one
# Yosys job, and the two builds share every module. The front end makes a
# module per instance, so the large build's instances that come out
# identical are merged before the checks, which then see each distinct
# module once instead of 2,500 instances.
elab_scripts_small := syn/elab_checks.ys syn/elab_flat.ys

elab-small:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/small.log -p "read_slang -F $(RTL_F) --top fm_top --keep-hierarchy $(slang_param_small); $(foreach script,$(elab_scripts_small),script $(script);)"
	@echo "elab-small: 1 passed, 0 failed"

elab-large:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/large-read.log -p "read_slang -F $(RTL_F) --top fm_top --keep-hierarchy $(slang_param_large); write_rtlil $(BUILD)/elab/large-instances.il"
	$(PYTHON) syn/elab_dedup.py $(BUILD)/elab/large-instances.il $(BUILD)/elab/large.il
	@rm -f $(BUILD)/elab/large-instances.il
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/large.log -p "read_rtlil $(BUILD)/elab/large.il; script syn/elab_checks.ys"
	@echo "elab-large: 1 passed, 0 failed"

# The longest suites go first, so that parallel jobs finish together
TEST_FIRST := test-top test-core test-debug
test: $(foreach target,$(TEST_FIRST),$(filter $(target),$(TEST_TARGETS))) $(filter-out $(TEST_FIRST),$(TEST_TARGETS))
	@echo "test: all $(words $(TEST_TARGETS)) suites passed"

clean:
	rm -rf $(BUILD)

# The README's test command, run by continuous integration. The stages run
# in two makes on $(JOBS) job slots each, with -k so that every test runs to
# its result. The first builds the large build's top-level harness, the
# longest chain of the run, while elab, lint and the proofs fill the other
# slots, and then the small build's harness fills the slot that the large
# one's Verilation, a single job, leaves idle. Started together with the unit
# models instead, the large harness's compile lost the job slots to theirs. The second make runs the other tests, then coverage,
# which merges the data their runs wrote, and the mutants, whose copies find
# the unit models in the compiler cache. Every target prints a closing line
# "NAME: N passed, M failed", and a missing line counts as one failure.
#
# Each stage prints how long after the start it finished and the CPU time of
# its recipes. Every recipe of the two makes runs under mk/ci_shell.sh, which
# logs its CPU time under the stage whose target asked for it first, and a
# recipe shared by two stages counts for that one.
CI_LOG := $(BUILD)/ci
CI_STAGES := elab lint test coverage formal mutants
CI_EARLY := elab lint formal
CI_LATE := test coverage mutants
ci_results_lint := $(addprefix lint-,$(BUILDS))
ci_results_elab := $(addprefix elab-,$(BUILDS))
ci_results_test := $(patsubst test-%,%,$(TEST_TARGETS))
ci_results_formal := formal
ci_results_mutants := mutants
ci_results_coverage := coverage

ifdef FM_CI_CPU
SHELL := $(CURDIR)/mk/ci_shell.sh
endif
$(foreach stage,$(CI_STAGES),$(eval ci-$(stage): export FM_CI_STAGE := $(stage)))

CI_FIRST := $(TOP_BUILD)/top-large/Vfm_dut $(TOP_BUILD)/top-small/Vfm_dut
$(CI_FIRST): export FM_CI_STAGE := test
ci_make = FM_CI_CPU=$(abspath $(CI_LOG))/cpu $(MAKE) -k -j$(JOBS) --no-print-directory --output-sync=target

.PHONY: $(addprefix ci-,$(CI_STAGES))

ci:
	@rm -rf $(CI_LOG); mkdir -p $(CI_LOG); date +%s > $(CI_LOG)/begin; touch $(CI_LOG)/cpu; \
	$(ci_make) $(CI_FIRST) $(addprefix ci-,$(CI_EARLY)) 2>&1 | tee $(CI_LOG)/ci.log; \
	status=$${PIPESTATUS[0]}; \
	$(ci_make) $(addprefix ci-,$(CI_LATE)) 2>&1 | tee -a $(CI_LOG)/ci.log; \
	if [ $${PIPESTATUS[0]} -ne 0 ]; then status=1; fi; passed=0; failed=0; \
	for name in $(foreach stage,$(CI_STAGES),$(ci_results_$(stage))); do \
	  line=$$(grep -E "^$$name: [0-9]+ passed, [0-9]+ failed$$" $(CI_LOG)/ci.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "ci: $$name ended without its closing line"; status=1; \
	    failed=$$((failed + 1)); continue; fi; \
	  set -- $$line; passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	done; \
	for stage in $(CI_STAGES); do \
	  cpu=$$(awk -v stage=$$stage '$$1 == stage { total += $$2 } END { printf "%d", total }' $(CI_LOG)/cpu); \
	  if [ -f $(CI_LOG)/$$stage.seconds ]; then seconds=$$(cat $(CI_LOG)/$$stage.seconds); \
	    printf "ci: %-8s finished after %3d min %02d s, %4d min %02d s CPU\n" $$stage \
	      $$((seconds / 60)) $$((seconds % 60)) $$((cpu / 60)) $$((cpu % 60)); \
	  else echo "ci: $$stage did not finish"; fi; \
	done; \
	seconds=$$(( $$(date +%s) - $$(cat $(CI_LOG)/begin) )); \
	cpu=$$(awk '{ total += $$2 } END { printf "%d", total }' $(CI_LOG)/cpu); \
	printf "ci: %-8s %3d min %02d s on %d jobs, %4d min %02d s CPU\n" total $$((seconds / 60)) $$((seconds % 60)) \
	  $(JOBS) $$((cpu / 60)) $$((cpu % 60)); \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then echo "ci: a stage failed outside its counts"; failed=1; fi; \
	echo "ci: $$passed passed, $$failed failed"; \
	exit $$status

$(addprefix ci-,$(CI_STAGES)): ci-%: %
	@echo $$(( $$(date +%s) - $$(cat $(CI_LOG)/begin) )) > $(CI_LOG)/$*.seconds

FORCE:
