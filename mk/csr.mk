# Core CSR counters against a 64-bit counter model
CSR_BUILD := $(BUILD)/timing/csr
CSR_SEEDS := 1 2 3
CSR_RTL := rtl/pkg/fm_pkg.sv rtl/core/fm_core_pkg.sv rtl/core/fm_core_csr.sv
CSR_TB := dv/tb/csr/tb_core_csr.sv

TEST_TARGETS += test-csr

.PHONY: test-csr

$(CSR_BUILD)/Vtb_core_csr: $(CSR_RTL) $(CSR_TB) mk/csr.mk
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_core_csr --Mdir $(CSR_BUILD) -o Vtb_core_csr \
		$(CSR_RTL) $(CSR_TB) > $(CSR_BUILD)/build.log 2>&1 || (tail -40 $(CSR_BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(CSR_BUILD) -f Vtb_core_csr.mk $(VERILATOR_MAKEFLAGS) \
		>> $(CSR_BUILD)/build.log 2>&1 || (tail -40 $(CSR_BUILD)/build.log; exit 1)

test-csr: $(CSR_BUILD)/Vtb_core_csr
	@passed=0; failed=0; \
	for seed in $(CSR_SEEDS); do \
	  log=$(CSR_BUILD)/seed$$seed.log; \
	  timeout 120 $(CSR_BUILD)/Vtb_core_csr +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  line=$$(grep -E '^tb_core_csr: [0-9]+ passed' $$log | tail -1); \
	  grep -E '^FAIL|Assertion' $$log | head -10; \
	  if [ $$status -ne 0 ] || [ -z "$$line" ]; then \
	    echo "csr seed $$seed: did not complete (see $$log)"; failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + $$(echo "$$line" | awk '{print $$2}'))); \
	    failed=$$((failed + $$(echo "$$line" | awk '{print $$4}'))); \
	  fi; \
	done; \
	echo "csr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
