# Line, branch and cover-point coverage over the runs of make test

COVERAGE_WORK := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_POINTS := dv/coverage/cover_points.tsv

# Every test target that runs a Verilator model, and the data folder each writes
COVERAGE_TESTS := test-top test-core test-csr test-counters test-debug test-vector test-nlu test-tcdm \
	test-icache test-ebp test-dma test-power test-router test-memtile
COVERAGE_GROUPS := top-large top-small core csr counters debug vector nlu tcdm icache ebp dma power router memtile

.PHONY: coverage

# The tests must have passed in this make, so the data are their own
coverage: $(COVERAGE_TESTS)
	@if [ "$(COVERAGE)" != 1 ]; then echo "coverage: the models were built with COVERAGE=$(COVERAGE)"; \
	  echo "coverage: 0 passed, 1 failed"; exit 1; fi
	@mkdir -p $(COVERAGE_WORK)
	$(PYTHON) dv/scripts/coverage_report.py --data $(COVERAGE_DATA) --groups "$(COVERAGE_GROUPS)" \
		--exclusions $(COVERAGE_EXCLUSIONS) --points $(COVERAGE_POINTS) \
		--harness $(TOP_BUILD)/top-large/cover --harness $(TOP_BUILD)/top-small/cover --work $(COVERAGE_WORK) \
		--known dv/tests/known_failures.txt \
		| tee $(COVERAGE_WORK)/summary.txt; exit $${PIPESTATUS[0]}
