# Vector unit testbench, large and small lane counts
VECTOR_BUILD := $(BUILD)/vector
VECTOR_SEEDS ?= 1 2
VECTOR_CONFIGS := large small
vector_param_large := -GLANES=4 -GBANKS=32
vector_param_small := -GLANES=2 -GBANKS=16
# Cover points of the test plan that the vector unit holds
VECTOR_COVER := $(addprefix dv/harness/,fm_dv_cover_nlu.sv fm_dv_cover_bind.sv)
VECTOR_SOURCES := $(wildcard rtl/vector/*.sv rtl/common/*.sv rtl/pkg/*.sv) dv/tb/vector/tb_vector.sv \
	dv/tb/vector/vector_model.svh dv/tb/vector/vector_sequences.svh dv/tb/vector/vector_vlsu_cases.svh \
	dv/tb/vector/vector_fp_reduce_cases.svh $(VECTOR_COVER)
# Directed runs beside the full one, each selected by the plusarg of its name
VECTOR_TESTS := masked_hold short_load_run serial_store_fault
VECTOR_MODEL := dv/model/fm_nlu_model.cpp dv/model/fm_fp_model.cpp
VECTOR_SOURCES += dv/tb/vector/vector_fp_cases.svh

TEST_TARGETS += test-vector

.PHONY: test-vector

# The test sequences compile into one function of about 100,000 lines, which
# takes ten times longer at -O1 than at -O0, while a seed runs only about
# twice as long unoptimized. So this model is compiled at -O0.
VECTOR_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

define vector_build
$(VECTOR_BUILD)/$(1)/Vtb_vector: $(VECTOR_SOURCES) $(VECTOR_MODEL) rtl/vector/vector.f mk/vector.mk
	@mkdir -p $(VECTOR_BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module tb_vector $(vector_param_$(1)) --Mdir $(VECTOR_BUILD)/$(1) \
		-o Vtb_vector -Idv/tb/vector -CFLAGS "-O0 -I$(CURDIR)/dv/model" \
		-F rtl/common/common.f -F rtl/vector/vector.f dv/tb/vector/tb_vector.sv $(VECTOR_COVER) \
		$(addprefix $(CURDIR)/,$(VECTOR_MODEL)) > $(VECTOR_BUILD)/$(1)/build.log 2>&1 \
		|| (tail -40 $(VECTOR_BUILD)/$(1)/build.log; exit 1)
	$$(MAKE) --no-print-directory -C $(VECTOR_BUILD)/$(1) -f Vtb_vector.mk $(VERILATOR_MAKEFLAGS) $(VECTOR_OPT) \
		>> $(VECTOR_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(VECTOR_BUILD)/$(1)/build.log; exit 1)
endef
$(foreach config,$(VECTOR_CONFIGS),$(eval $(call vector_build,$(config))))

# Each seed also randomizes every flop at time zero. A failing check that
# names itself "(check NAME)" is a known issue when dv/tests/known_failures.txt
# has the line "vector CONFIG NAME reason". Known failures are counted as
# failures but do not fail the target, as for the top-level tests. A run that
# ends without its summary line counts as one failure more than its known
# ones.
VECTOR_KNOWN_FAILURES := dv/tests/known_failures.txt

test-vector: $(foreach config,$(VECTOR_CONFIGS),$(VECTOR_BUILD)/$(config)/Vtb_vector)
	@mkdir -p $(COVERAGE_DATA)/vector
	@passed=0; failed=0; known=0; status=0; \
	for config in $(VECTOR_CONFIGS); do \
	  for seed in $(VECTOR_SEEDS); do \
	  for test in full $(VECTOR_TESTS); do \
	    if [ $$test = full ]; then run=$$seed; args=; log=seed$$seed; prefix="$$config seed $$seed"; \
	    else run=$$test-$$seed; args=+$$test; log=$$test-seed$$seed; prefix="$$config $$test seed $$seed"; fi; \
	    log=$(VECTOR_BUILD)/$$config/$$log.log; \
	    $(VECTOR_BUILD)/$$config/Vtb_vector $$args +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed $(call coverage_file,vector/$$config-$$run) > $$log 2>&1; run_status=$$?; \
	    line=$$(grep -E '^vector: [0-9]+ passed' $$log | tail -1); \
	    if [ -z "$$line" ]; then status=1; tail -20 $$log; fi; \
	    grep -E 'FAIL|Assertion|rate|softmax row|requantize|load behind a store|^vlsu (eight|masked hold|serial)' $$log | head -20 | \
	      sed "s/^/$$prefix: /"; \
	    run_failed=$$(echo "$$line" | awk '{print $$4 + 0}'); \
	    run_known=0; \
	    for name in $$(sed -nE 's/^FAIL .*\(check ([a-z0-9_]+)\)$$/\1/p' $$log); do \
	      if grep -qE "^vector $$config $$name( |$$)" $(VECTOR_KNOWN_FAILURES); then \
	        run_known=$$((run_known + 1)); fi; \
	    done; \
	    if [ -z "$$line" ]; then run_failed=$$((run_known + 1)); fi; \
	    if [ $$run_status -ne 0 ] && [ $$run_failed -ne $$run_known -o $$run_known -eq 0 ]; then status=1; fi; \
	    passed=$$((passed + $$(echo "$$line" | awk '{print $$2 + 0}'))); \
	    failed=$$((failed + run_failed)); \
	    known=$$((known + run_known)); \
	  done; \
	  done; \
	done; \
	if [ $$status -ne 0 ] && [ $$failed -eq $$known ]; then failed=$$((failed + 1)); fi; \
	echo "vector: $$passed passed, $$failed failed"; \
	if [ $$known -ne 0 ]; then echo "vector: $$known of the failures are known issues in $(VECTOR_KNOWN_FAILURES)"; fi; \
	[ $$failed -eq $$known ]
