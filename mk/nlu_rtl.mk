# Non-linear unit RTL against the C++ model
NLU_RTL_BUILD := $(BUILD)/memnlu/nlu
NLU_RTL_SOURCES := rtl/pkg/fm_pkg.sv rtl/pkg/fm_nlu_tables_pkg.sv rtl/vector/fm_nlu_fp_front.sv \
	rtl/vector/fm_nlu_bf16_round.sv rtl/vector/fm_nlu.sv \
	dv/tb/nlu/tb_nlu.sv dv/harness/fm_dv_cover_nlu.sv dv/harness/fm_dv_cover_bind.sv
NLU_RTL_MODEL := dv/model/fm_nlu_model.cpp
NLU_RTL_SEEDS := 1 2

TEST_TARGETS += test-nlu

.PHONY: test-nlu

$(NLU_RTL_BUILD)/Vtb_nlu: $(NLU_RTL_SOURCES) $(NLU_RTL_MODEL) dv/model/fm_nlu_model.h \
		dv/model/fm_nlu_tables.h mk/nlu_rtl.mk
	@mkdir -p $(NLU_RTL_BUILD)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_nlu --Mdir $(NLU_RTL_BUILD) -o Vtb_nlu \
		-CFLAGS "-O2 -I$(CURDIR)/dv/model" $(NLU_RTL_SOURCES) $(CURDIR)/$(NLU_RTL_MODEL) \
		> $(NLU_RTL_BUILD)/build.log 2>&1 || (tail -40 $(NLU_RTL_BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(NLU_RTL_BUILD) -f Vtb_nlu.mk $(VERILATOR_MAKEFLAGS) \
		>> $(NLU_RTL_BUILD)/build.log 2>&1 || (tail -40 $(NLU_RTL_BUILD)/build.log; exit 1)

# Each seed also randomizes every flop at time zero
test-nlu: $(NLU_RTL_BUILD)/Vtb_nlu
	@mkdir -p $(COVERAGE_DATA)/nlu
	@passed=0; failed=0; status=0; \
	for seed in $(NLU_RTL_SEEDS); do \
	  log=$(NLU_RTL_BUILD)/seed$$seed.log; \
	  $(NLU_RTL_BUILD)/Vtb_nlu +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    $(call coverage_file,nlu/$$seed) > $$log 2>&1 || status=1; \
	  line=$$(grep -E '^nlu: [0-9]+ passed' $$log | tail -1); \
	  if [ -z "$$line" ]; then status=1; tail -20 $$log; fi; \
	  grep -E 'FAIL|Error|Assertion' $$log | head -20; \
	  passed=$$((passed + $$(echo "$$line" | awk '{print $$2 + 0}'))); \
	  failed=$$((failed + $$(echo "$$line" | awk '{print $$4 + 0}'))); \
	done; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "nlu: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
