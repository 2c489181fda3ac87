# Debug module unit test
DEBUG_BUILD := $(BUILD)/debug
DEBUG_SEEDS ?= 1 2 3
DEBUG_CONFIGS ?= large small
DEBUG_SIM_TIMEOUT := 60
DEBUG_VERILATOR := $(VERILATOR) $(VERILATOR_BINARY) --assert \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

DEBUG_RTL := rtl/common/common.f rtl/top/top.f $(wildcard rtl/top/fm_debug*.sv) rtl/top/fm_apb_regs.sv
DEBUG_TB := dv/tb/debug/tb_debug_harts.sv dv/tb/debug/tb_debug_memory.sv dv/tb/debug/tb_debug.sv

# Large build with the cores answering directly, small build behind two
# register stages each way
debug_params_large := -GCLUSTERS=4 -GCORES=4 -GLATENCY=0
debug_params_small := -GCLUSTERS=2 -GCORES=2 -GLATENCY=2

TEST_TARGETS += test-debug

.PHONY: test-debug

$(DEBUG_BUILD)/%/tb: $(DEBUG_RTL) $(DEBUG_TB) mk/debug.mk
	@mkdir -p $(DEBUG_BUILD)
	$(DEBUG_VERILATOR) --top-module tb_debug $(debug_params_$*) -F rtl/common/common.f -F rtl/top/top.f \
		$(DEBUG_TB) --Mdir $(DEBUG_BUILD)/$* -o tb > $(DEBUG_BUILD)/$*.build.log 2>&1 \
		|| (tail -n 30 $(DEBUG_BUILD)/$*.build.log; exit 1)
	$(MAKE) --no-print-directory -C $(DEBUG_BUILD)/$* -f Vtb_debug.mk $(VERILATOR_MAKEFLAGS) \
		>> $(DEBUG_BUILD)/$*.build.log 2>&1 || (tail -n 30 $(DEBUG_BUILD)/$*.build.log; exit 1)

# A run that crashes, trips an assertion or times out counts as one failure
test-debug: $(foreach config,$(DEBUG_CONFIGS),$(DEBUG_BUILD)/$(config)/tb)
	@mkdir -p $(COVERAGE_DATA)/debug
	@passed=0; failed=0; \
	for config in $(DEBUG_CONFIGS); do \
	  for seed in $(DEBUG_SEEDS); do \
	    log=$(DEBUG_BUILD)/$$config.seed$$seed.log; \
	    timeout $(DEBUG_SIM_TIMEOUT) $(DEBUG_BUILD)/$$config/tb \
	      +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      $(call coverage_file,debug/$$config-$$seed) > $$log 2>&1; \
	    status=$$?; \
	    line=$$(grep -E '^tb_debug: [0-9]+ passed, [0-9]+ failed' $$log | tail -1); \
	    if [ $$status -ne 0 ] || [ -z "$$line" ]; then \
	      echo "$$config seed $$seed: did not complete (see $$log)"; \
	      grep -m 5 -E 'Error|FAIL|watchdog' $$log; \
	      failed=$$((failed + 1)); \
	    else \
	      grep -E '^FAIL' $$log | sed "s/^/$$config seed $$seed: /"; \
	      passed=$$((passed + $$(echo "$$line" | awk '{print $$2}'))); \
	      failed=$$((failed + $$(echo "$$line" | awk '{print $$4}'))); \
	    fi; \
	  done; \
	done; \
	echo "debug: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
