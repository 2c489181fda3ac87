# Event counters, mcountinhibit, mcounteren and user-mode counter reads of the core CSR unit
COUNTERS_BUILD := $(BUILD)/counters
COUNTERS_SEEDS := 1 2 3
COUNTERS_RTL := rtl/pkg/fm_pkg.sv rtl/core/fm_core_pkg.sv rtl/core/fm_core_csr.sv
COUNTERS_TB := dv/tb/csr/tb_core_counters.sv

TEST_TARGETS += test-counters

.PHONY: test-counters

$(COUNTERS_BUILD)/Vtb_core_counters: $(COUNTERS_RTL) $(COUNTERS_TB) mk/counters.mk
	@mkdir -p $(COUNTERS_BUILD)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_core_counters --Mdir $(COUNTERS_BUILD) -o Vtb_core_counters \
		$(COUNTERS_RTL) $(COUNTERS_TB) > $(COUNTERS_BUILD)/build.log 2>&1 \
		|| (tail -40 $(COUNTERS_BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(COUNTERS_BUILD) -f Vtb_core_counters.mk $(VERILATOR_MAKEFLAGS) \
		>> $(COUNTERS_BUILD)/build.log 2>&1 || (tail -40 $(COUNTERS_BUILD)/build.log; exit 1)

test-counters: $(COUNTERS_BUILD)/Vtb_core_counters
	@passed=0; failed=0; \
	for seed in $(COUNTERS_SEEDS); do \
	  log=$(COUNTERS_BUILD)/seed$$seed.log; \
	  timeout 120 $(COUNTERS_BUILD)/Vtb_core_counters +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  line=$$(grep -E '^tb_core_counters: [0-9]+ passed' $$log | tail -1); \
	  grep -E '^FAIL|Assertion' $$log | head -10; \
	  if [ $$status -ne 0 ] || [ -z "$$line" ]; then \
	    echo "counters seed $$seed: did not complete (see $$log)"; failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + $$(echo "$$line" | awk '{print $$2}'))); \
	    failed=$$((failed + $$(echo "$$line" | awk '{print $$4}'))); \
	  fi; \
	done; \
	echo "counters: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
