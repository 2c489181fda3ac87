# Top-level Verilator harness and end-to-end tests

TOP_BUILD := $(BUILD)/harness
TOP_SEED ?= 1
# 1 once fm_core and fm_vector carry the commit and store trace ports
TOP_TRACE ?= 0
TOP_WAVES ?= 0

TOP_RANDOM_SEEDS_large := 1 2 3 4
TOP_RANDOM_SEEDS_small := 1 2
TOP_ERROR_SEEDS_large := 1 2
TOP_ERROR_SEEDS_small := 1

# Each test group of the harness lists its cases here, one block per file of dv/harness
TOP_TESTS_BASE := apb_registers tiles ordering traffic block_reset
TOP_TESTS_KERNELS := softmax_random softmax_equal softmax_dominant
TOP_TESTS_KERNELS_LARGE := softmax_target
TOP_TESTS_POWER := qchannel_stop qchannel_deny_event qchannel_deny_error qchannel_power_request
TOP_TESTS_MESH := mesh_traffic mesh_fetch mesh_read_stall dma_queue mesh_vector mesh_bank reset_refill \
	reset_ndmreset_traffic reset_block_traffic reset_qchannel_traffic
TOP_TESTS_DEBUG :=

TOP_TESTS_COMMON := $(TOP_TESTS_BASE) $(TOP_TESTS_KERNELS) $(TOP_TESTS_POWER) $(TOP_TESTS_MESH) $(TOP_TESTS_DEBUG)
TOP_TESTS_large := $(TOP_TESTS_COMMON) $(TOP_TESTS_KERNELS_LARGE) $(addprefix random_,$(TOP_RANDOM_SEEDS_large)) \
	$(addprefix random_errors_,$(TOP_ERROR_SEEDS_large))
TOP_TESTS_small := $(TOP_TESTS_COMMON) $(addprefix random_,$(TOP_RANDOM_SEEDS_small)) \
	$(addprefix random_errors_,$(TOP_ERROR_SEEDS_small))

# Failing tests that stay in the suite as known issues, one per line:
# kind, build and test name, then the reason
TOP_KNOWN_FAILURES := dv/tests/known_failures.txt

TOP_TESTS := test-top
TEST_TARGETS += $(TOP_TESTS)

TOP_PROGRAMS := $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,softmax tiles ordering traffic qchannel))
TOP_MESH_PROGRAMS := mesh_traffic mesh_fetch dma_queue mesh_vector mesh_bank mesh_stop
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_MESH_PROGRAMS) reset_refill))
TOP_RANDOM_ELFS := $(sort $(foreach seed,$(TOP_RANDOM_SEEDS_large) $(TOP_RANDOM_SEEDS_small), \
	$(TOP_BUILD)/random/random_$(seed).elf) $(foreach seed,$(TOP_ERROR_SEEDS_large) $(TOP_ERROR_SEEDS_small), \
	$(TOP_BUILD)/random/random_errors_$(seed).elf))

TOP_HARNESS_SOURCES := $(wildcard dv/harness/*.cpp)
TOP_MODEL_SOURCES := $(filter-out dv/model/fm_model_main.cpp,$(wildcard dv/model/fm_model_*.cpp)) \
	dv/model/fm_nlu_model.cpp
TOP_HEADERS := $(wildcard dv/harness/*.h dv/model/*.h)
TOP_RTL := $(shell find rtl -name '*.sv' -o -name '*.f')

TOP_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --prefix Vfm_dut -o Vfm_dut
top_small_large := 0
top_small_small := 1
top_cflags = -std=c++17 -O1 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/model \
	-DFM_SMALL=$(top_small_$(1))
top_trace_sv := $(if $(filter 1,$(TOP_TRACE)),$(addprefix dv/harness/,fm_dv_commit_monitor.sv \
	fm_dv_vector_store_monitor.sv fm_dv_trace_bind.sv))
top_trace_define := $(if $(filter 1,$(TOP_TRACE)),-DFM_DV_TRACE)
top_waves_flags := $(if $(filter 1,$(TOP_WAVES)),--trace-fst)
top_waves_define := $(if $(filter 1,$(TOP_WAVES)),-DFM_WAVES)

.PHONY: test-top test-top-large test-top-small top-harness

$(TOP_BUILD)/top-%/Vfm_dut: $(TOP_RTL) $(top_trace_sv) $(TOP_HARNESS_SOURCES) $(TOP_MODEL_SOURCES) $(TOP_HEADERS) mk/top.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(top_waves_flags) --Mdir $(@D)/obj -F rtl/fm.f $(top_trace_sv) \
		--top-module fm_top -GSMALL=$(top_small_$*) \
		-CFLAGS "$(call top_cflags,$*) $(top_trace_define) $(top_waves_define)" \
		$(abspath $(TOP_HARNESS_SOURCES) $(TOP_MODEL_SOURCES)) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; exit 1)
	cp $(@D)/obj/Vfm_dut $@

# Random programs, one source for both builds
$(TOP_BUILD)/random/random_%.S: dv/harness/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/harness/gen_random.py --seed $* -o $@

$(TOP_BUILD)/random/random_errors_%.S: dv/harness/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/harness/gen_random.py --seed $* --errors -o $@

.SECONDARY: $(TOP_RANDOM_ELFS:.elf=.S)

$(TOP_BUILD)/random/%.elf: $(TOP_BUILD)/random/%.S $(SW_DEPS)
	$(SW_CC) $(SW_CFLAGS) -T $(SW_DIR)/fm_dram.ld $(SW_RUNTIME) $< -o $@

top-harness: $(TOP_BUILD)/top-large/Vfm_dut $(TOP_BUILD)/top-small/Vfm_dut

# Runs "kind:build:test" triples and prints one line per test and a summary.
# A run that ends without its result line counts as failed.
define top_run
	@pass=0; fail=0; known=0; \
	for job in $(2); do \
	  kind=$${job%%:*}; rest=$${job#*:}; build=$${rest%%:*}; test=$${rest#*:}; \
	  dir=$(TOP_BUILD)/$$kind-$$build; log=$$dir/$$test.log; \
	  if $$dir/Vfm_dut +test=$$test +seed=$(TOP_SEED) +sw=$(SW_BUILD) +random=$(TOP_BUILD)/random \
	      +cover=$$dir/cover.txt +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 > $$log 2>&1; then \
	    pass=$$((pass + 1)); \
	  elif grep -qE "^$$kind $$build $$test( |$$)" $(TOP_KNOWN_FAILURES); then \
	    fail=$$((fail + 1)); known=$$((known + 1)); \
	  else fail=$$((fail + 1)); fi; \
	  grep -E "^$$kind $$build $$test seed=[0-9]+: (PASS|FAIL)" $$log \
	    || echo "$$kind $$build $$test seed=$(TOP_SEED): FAIL no result line, see $$log"; \
	done; \
	echo "$(1): $$pass passed, $$fail failed"; \
	if [ $$known -ne 0 ]; then echo "$(1): $$known of the failures are known issues in $(TOP_KNOWN_FAILURES)"; fi; \
	test $$fail -eq $$known
endef

top_jobs = $(foreach test,$(3),$(1):$(2):$(test))

test-top: $(TOP_BUILD)/top-large/Vfm_dut $(TOP_BUILD)/top-small/Vfm_dut $(TOP_PROGRAMS) $(TOP_RANDOM_ELFS)
	@rm -f $(TOP_BUILD)/top-*/cover.txt
	$(call top_run,top,$(call top_jobs,top,large,$(TOP_TESTS_large)) $(call top_jobs,top,small,$(TOP_TESTS_small)))

test-top-large: $(TOP_BUILD)/top-large/Vfm_dut $(TOP_PROGRAMS) $(TOP_RANDOM_ELFS)
	@rm -f $(TOP_BUILD)/top-large/cover.txt
	$(call top_run,top,$(call top_jobs,top,large,$(TOP_TESTS_large)))

test-top-small: $(TOP_BUILD)/top-small/Vfm_dut $(TOP_PROGRAMS) $(TOP_RANDOM_ELFS)
	@rm -f $(TOP_BUILD)/top-small/cover.txt
	$(call top_run,top,$(call top_jobs,top,small,$(TOP_TESTS_small)))

# The mesh, DMA and reset programs share their synchronization routines
$(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_MESH_PROGRAMS))): dv/tests/cases/top/mesh_common.inc
