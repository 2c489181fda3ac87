# Shared memory against its scoreboard, both build sizes
TCDM_BUILD := $(BUILD)/memnlu/tcdm
TCDM_RTL := rtl/pkg/fm_pkg.sv rtl/common/fm_clock_gate.sv rtl/common/fm_sram_1rw.sv \
	rtl/cluster/fm_tcdm_bank.sv rtl/cluster/fm_tcdm_reservation.sv \
	rtl/cluster/fm_tcdm.sv
TCDM_TB := dv/formal/fm_tcdm_sva.sv dv/tb/tcdm/tb_tcdm.sv
TCDM_CONFIGS := large small
TCDM_SEEDS := 1 2 3
tcdm_param_large := -GCORES=4 -GLANES=4 -GBANKS=32 -GBANK_WORDS=1024
tcdm_param_small := -GCORES=2 -GLANES=2 -GBANKS=16 -GBANK_WORDS=512

TEST_TARGETS += test-tcdm

.PHONY: test-tcdm

$(TCDM_BUILD)/%/Vtb_tcdm: $(TCDM_RTL) $(TCDM_TB) mk/tcdm.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_tcdm $(tcdm_param_$*) --Mdir $(dir $@) -o Vtb_tcdm \
		-CFLAGS -O1 $(TCDM_RTL) $(TCDM_TB) > $(dir $@)build.log 2>&1 \
		|| (tail -40 $(dir $@)build.log; exit 1)
	$(MAKE) --no-print-directory -C $(dir $@) -f Vtb_tcdm.mk $(VERILATOR_MAKEFLAGS) \
		>> $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; exit 1)

# Each seed also randomizes every flop and the SRAM contents at time zero
test-tcdm: $(foreach config,$(TCDM_CONFIGS),$(TCDM_BUILD)/$(config)/Vtb_tcdm)
	@mkdir -p $(COVERAGE_DATA)/tcdm
	@passed=0; failed=0; status=0; \
	for config in $(TCDM_CONFIGS); do \
	  for seed in $(TCDM_SEEDS); do \
	    log=$(TCDM_BUILD)/$$config/seed$$seed.log; \
	    $(TCDM_BUILD)/$$config/Vtb_tcdm +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed $(call coverage_file,tcdm/$$config-$$seed) > $$log 2>&1 || status=1; \
	    line=$$(grep -E '^tcdm: [0-9]+ passed' $$log | tail -1); \
	    if [ -z "$$line" ]; then status=1; tail -20 $$log; line="tcdm: 0 passed, 1 failed"; fi; \
	    grep -E 'FAIL|Error|Assertion' $$log | head -20; \
	    grep -E '^tcdm: [0-9]+ ports' $$log | sed "s/^tcdm:/tcdm $$config seed $$seed:/"; \
	    passed=$$((passed + $$(echo "$$line" | awk '{print $$2}'))); \
	    failed=$$((failed + $$(echo "$$line" | awk '{print $$4}'))); \
	  done; \
	done; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "tcdm: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
