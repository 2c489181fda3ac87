# Floating-point datapath and adder against the C++ model
VFPU_BUILD := $(BUILD)/vfpu
VFPU_SEEDS := 1 2 3
VFPU_SOURCES := $(wildcard rtl/vector/*.sv rtl/common/*.sv rtl/pkg/*.sv) rtl/vector/vector.f \
	dv/tb/vfpu/tb_vfpu_pkg.sv dv/tb/vfpu/fm_dv_cover_vfpu.sv dv/tb/vfpu/fm_dv_cover_vfadd.sv \
	dv/tb/vfpu/tb_vfpu.sv
VFPU_MODEL := dv/model/fm_fp_model.cpp

TEST_TARGETS += test-vfpu
COVERAGE_TESTS += test-vfpu
COVERAGE_GROUPS += vfpu

.PHONY: test-vfpu

coverage: test-vfpu

$(VFPU_BUILD)/Vtb_vfpu: $(VFPU_SOURCES) $(VFPU_MODEL) dv/model/fm_fp_model.h mk/vfpu.mk
	@mkdir -p $(VFPU_BUILD)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_vfpu --Mdir $(VFPU_BUILD) -o Vtb_vfpu \
		-CFLAGS "-I$(CURDIR)/dv/model" -F rtl/common/common.f -F rtl/vector/vector.f \
		dv/tb/vfpu/tb_vfpu_pkg.sv dv/tb/vfpu/fm_dv_cover_vfpu.sv dv/tb/vfpu/fm_dv_cover_vfadd.sv \
		dv/tb/vfpu/tb_vfpu.sv $(CURDIR)/$(VFPU_MODEL) \
		> $(VFPU_BUILD)/build.log 2>&1 || (tail -40 $(VFPU_BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(VFPU_BUILD) -f Vtb_vfpu.mk $(VERILATOR_MAKEFLAGS) \
		>> $(VFPU_BUILD)/build.log 2>&1 || (tail -40 $(VFPU_BUILD)/build.log; exit 1)

# Each seed also randomizes every flop at time zero
test-vfpu: $(VFPU_BUILD)/Vtb_vfpu
	@mkdir -p $(COVERAGE_DATA)/vfpu
	@passed=0; failed=0; status=0; \
	for seed in $(VFPU_SEEDS); do \
	  log=$(VFPU_BUILD)/seed$$seed.log; \
	  $(VFPU_BUILD)/Vtb_vfpu +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    $(call coverage_file,vfpu/$$seed) > $$log 2>&1 || status=1; \
	  line=$$(grep -E '^vfpu: [0-9]+ passed' $$log | tail -1); \
	  if [ -z "$$line" ]; then status=1; tail -20 $$log; fi; \
	  grep -E 'FAIL|Error|Assertion|mismatches' $$log | head -40; \
	  passed=$$((passed + $$(echo "$$line" | awk '{print $$2 + 0}'))); \
	  failed=$$((failed + $$(echo "$$line" | awk '{print $$4 + 0}'))); \
	done; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "vfpu: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
