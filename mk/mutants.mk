# One-line RTL faults of the units whose own tests pass, from the committed table
# The cluster and host-register rows are killed only by top-level tests, so
# make ci leaves them to make mutants-release, which runs them before a release
MUTANT_UNITS ?= core router memtile tcdm nlu dma ebp icache power vector debug counters \
	vlsu ni link l2 axi common vfpu
MUTANT_RELEASE_UNITS := cluster apb
ifneq ($(filter mutants ci ci-mutants,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(if $(MUTANT_UNITS),$(shell $(PYTHON) dv/scripts/mutants.py list --tests $(MUTANT_UNITS)))
endif
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst =, ,$(row))))
MUTANT_VERDICTS := $(patsubst %,$(BUILD)/mutants/%.verdict,$(MUTANT_IDS))

# Each mutant is a job of its own. Its test runs in a copy of the tree with a
# recursive make, so the copy compiles with this make's job slots.
mutants: $(MUTANT_VERDICTS)
	@if [ -z "$(MUTANT_UNITS)" ]; then echo "mutants: no unit enabled"; exit 1; fi
	@$(PYTHON) dv/scripts/mutants.py report --build $(BUILD) $(MUTANT_UNITS)

$(MUTANT_VERDICTS): $(BUILD)/mutants/%.verdict: FORCE
	@$(PYTHON) dv/scripts/mutants.py run-one --build $(BUILD) --make "$(MAKE)" $*

# A mutant starts only after its test has run on the unchanged RTL here, so
# that the copy finds every file it does not change in the compiler cache. A
# unit test that fails holds back its mutants, which then fail for want of a
# verdict. A top-level test (TARGET:NAME) waits for that one test's result.
mutant_test = $(if $(findstring :,$(1)),$(BUILD)/harness/top-$(lastword $(subst -, ,$(firstword \
	$(subst :, ,$(1)))))/$(lastword $(subst :, ,$(1))).result,$(1))
$(foreach row,$(MUTANT_ROWS),$(eval $(BUILD)/mutants/$(firstword $(subst =, ,$(row))).verdict: | \
	$(call mutant_test,$(lastword $(subst =, ,$(row))))))

.PHONY: mutants-release

mutants-release:
	$(MAKE) --no-print-directory mutants MUTANT_UNITS="$(MUTANT_RELEASE_UNITS)"
