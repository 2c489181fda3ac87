# Vector unit testbench, large and small lane counts
VECTOR_BUILD := $(BUILD)/vector
VECTOR_SEEDS ?= 1 2
VECTOR_CONFIGS := large small
vector_param_large := -GLANES=4 -GBANKS=32
vector_param_small := -GLANES=2 -GBANKS=16
VECTOR_SOURCES := $(wildcard rtl/vector/*.sv rtl/common/*.sv rtl/pkg/*.sv) dv/tb/vector/tb_vector.sv \
	dv/tb/vector/vector_model.svh dv/tb/vector/vector_sequences.svh
VECTOR_MODEL := dv/model/fm_nlu_model.cpp

TEST_TARGETS += test-vector

.PHONY: test-vector

define vector_build
$(VECTOR_BUILD)/$(1)/Vtb_vector: $(VECTOR_SOURCES) $(VECTOR_MODEL) rtl/vector/vector.f mk/vector.mk
	@mkdir -p $(VECTOR_BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_vector $(vector_param_$(1)) --Mdir $(VECTOR_BUILD)/$(1) \
		-o Vtb_vector -Idv/tb/vector -CFLAGS "-O1 -I$(CURDIR)/dv/model" \
		-F rtl/common/common.f -F rtl/vector/vector.f dv/tb/vector/tb_vector.sv \
		$(CURDIR)/$(VECTOR_MODEL) > $(VECTOR_BUILD)/$(1)/build.log 2>&1 \
		|| (tail -40 $(VECTOR_BUILD)/$(1)/build.log; exit 1)
	$$(MAKE) --no-print-directory -C $(VECTOR_BUILD)/$(1) -f Vtb_vector.mk $(VERILATOR_MAKEFLAGS) \
		>> $(VECTOR_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(VECTOR_BUILD)/$(1)/build.log; exit 1)
endef
$(foreach config,$(VECTOR_CONFIGS),$(eval $(call vector_build,$(config))))

# Each seed also randomizes every flop at time zero
test-vector: $(foreach config,$(VECTOR_CONFIGS),$(VECTOR_BUILD)/$(config)/Vtb_vector)
	@passed=0; failed=0; status=0; \
	for config in $(VECTOR_CONFIGS); do \
	  for seed in $(VECTOR_SEEDS); do \
	    log=$(VECTOR_BUILD)/$$config/seed$$seed.log; \
	    $(VECTOR_BUILD)/$$config/Vtb_vector +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1 || status=1; \
	    line=$$(grep -E '^vector: [0-9]+ passed' $$log | tail -1); \
	    if [ -z "$$line" ]; then status=1; tail -20 $$log; fi; \
	    grep -E 'FAIL|Assertion|rate|softmax row|load behind a store' $$log | head -20 | sed "s/^/$$config seed $$seed: /"; \
	    passed=$$((passed + $$(echo "$$line" | awk '{print $$2 + 0}'))); \
	    failed=$$((failed + $$(echo "$$line" | awk '{print $$4 + 0}'))); \
	  done; \
	done; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "vector: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
