# One-line RTL faults of the units whose own tests pass, from the committed table
MUTANT_UNITS ?= cluster apb core router memtile tcdm nlu dma ebp icache power vector debug counters \
	vlsu ni link l2 axi common
ifneq ($(filter mutants ci ci-mutants,$(MAKECMDGOALS)),)
MUTANT_IDS := $(if $(MUTANT_UNITS),$(shell $(PYTHON) dv/scripts/mutants.py list $(MUTANT_UNITS)))
endif
MUTANT_VERDICTS := $(patsubst %,$(BUILD)/mutants/%.verdict,$(MUTANT_IDS))

# Each mutant is a job of its own. Its test runs in a copy of the tree with a
# recursive make, so the copy compiles with this make's job slots.
mutants: $(MUTANT_VERDICTS)
	@if [ -z "$(MUTANT_UNITS)" ]; then echo "mutants: no unit enabled"; exit 1; fi
	@$(PYTHON) dv/scripts/mutants.py report --build $(BUILD) $(MUTANT_UNITS)

$(MUTANT_VERDICTS): $(BUILD)/mutants/%.verdict: FORCE
	@$(PYTHON) dv/scripts/mutants.py run-one --build $(BUILD) --make "$(MAKE)" $*
