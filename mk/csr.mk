# Core CSR unit: counters and CSR accesses (tb_core_csr), and the event
# counters, mcountinhibit, mcounteren and user-mode counter reads
# (tb_core_counters), each against a model in its testbench
CSR_BUILD := $(BUILD)/csr
CSR_SEEDS := 1 2 3
CSR_RTL := rtl/pkg/fm_pkg.sv rtl/core/fm_core_pkg.sv rtl/core/fm_core_csr.sv

TEST_TARGETS += test-csr test-counters

.PHONY: test-csr test-counters

# $(1) is the test name, $(2) the testbench module; the summary line adds up
# the checks of every seed
define csr_unit_test
$(CSR_BUILD)/$(1)/V$(2): $(CSR_RTL) dv/tb/csr/$(2).sv mk/csr.mk
	@mkdir -p $(CSR_BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module $(2) --Mdir $(CSR_BUILD)/$(1) -o V$(2) \
		$(CSR_RTL) dv/tb/csr/$(2).sv > $(CSR_BUILD)/$(1)/build.log 2>&1 \
		|| (tail -40 $(CSR_BUILD)/$(1)/build.log; exit 1)
	$$(MAKE) --no-print-directory -C $(CSR_BUILD)/$(1) -f V$(2).mk $(VERILATOR_MAKEFLAGS) \
		>> $(CSR_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(CSR_BUILD)/$(1)/build.log; exit 1)

test-$(1): $(CSR_BUILD)/$(1)/V$(2)
	@mkdir -p $(COVERAGE_DATA)/$(1)
	@passed=0; failed=0; \
	for seed in $(CSR_SEEDS); do \
	  log=$(CSR_BUILD)/$(1)/seed$$$$seed.log; \
	  timeout 120 $(CSR_BUILD)/$(1)/V$(2) +seed=$$$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$$$seed $(call coverage_file,$(1)/$$$$seed) > $$$$log 2>&1; \
	  status=$$$$?; \
	  line=$$$$(grep -E '^$(2): [0-9]+ passed' $$$$log | tail -1); \
	  grep -E '^FAIL|Assertion' $$$$log | head -10; \
	  if [ $$$$status -ne 0 ] || [ -z "$$$$line" ]; then \
	    echo "$(1) seed $$$$seed: did not complete (see $$$$log)"; failed=$$$$((failed + 1)); \
	  else \
	    passed=$$$$((passed + $$$$(echo "$$$$line" | awk '{print $$$$2}'))); \
	    failed=$$$$((failed + $$$$(echo "$$$$line" | awk '{print $$$$4}'))); \
	  fi; \
	done; \
	echo "$(1): $$$$passed passed, $$$$failed failed"; \
	[ $$$$failed -eq 0 ]
endef

$(eval $(call csr_unit_test,csr,tb_core_csr))
$(eval $(call csr_unit_test,counters,tb_core_counters))
