# Top-level Verilator harness and end-to-end tests

TOP_BUILD := $(BUILD)/harness
TOP_SEED ?= 1
# Lockstep comparison of every commit and store. 0 builds without the trace
# monitors, and the tests then compare end states.
TOP_TRACE ?= 1
TOP_WAVES ?= 0

TOP_RANDOM_SEEDS_large := 1 2 3 4
TOP_RANDOM_SEEDS_small := 1 2
TOP_ERROR_SEEDS_large := 1 2
TOP_ERROR_SEEDS_small := 1

# Each test group of the harness lists its cases here, one block per file of dv/harness
TOP_TESTS_BASE := apb_registers tiles ordering traffic block_reset
TOP_TESTS_KERNELS := softmax_random softmax_equal softmax_dominant softmax_target gemm
TOP_TESTS_KERNELS_LARGE := gemm_target
TOP_TESTS_POWER := qchannel_stop qchannel_deny_event qchannel_deny_error qchannel_power_request \
	power_barrier power_barrier_activity wfi_doorbell wfi_interrupt wfi_bus_error power_store_error \
	qchannel_fetch_enable power_remote qchannel_vector qchannel_barrier_dma qchannel_clusters barrier_dma_align \
	qchannel_drain_limit irq_set_clear
TOP_TESTS_MESH := mesh_traffic mesh_fetch mesh_read_stall dma_queue mesh_vector mesh_bank reset_refill \
	reset_ndmreset_traffic reset_block_traffic reset_qchannel_traffic mesh_order mesh_dma mesh_drain reset_epoch \
	reset_epoch_load mesh_drain_loads reset_ndmreset_dma dma_random axi_outstanding
TOP_TESTS_DEBUG := debug_run_control debug_registers debug_busy debug_step debug_sba debug_barrier_halt debug_vector_halt \
	debug_ndmreset debug_stopped_cluster debug_qchannel_halted reset_idle_cluster counters_software counters_vector_stall counters_gated \
	counters_abstract counters_wrap
TOP_TESTS_GATING := gating_barrier barrier_release gating_test_enable
TOP_TESTS_VECTOR := vector_ops vector_memory vector_chain
TOP_TESTS_VLSU := fence_vector_store vlsu_timing vector_wait_load
TOP_TESTS_START := boot_address serial_store
TOP_TESTS_RESET := reset_skew reset_qchannel_boot reset_qchannel_ndmreset reset_qchannel_exit reset_qchannel_in_ndmreset
TOP_TESTS_LOAD := load_use
TOP_TESTS_RULES := register_rules access_map icache_code pmp_user barrier_rules nlu_corners
TOP_TESTS_FP := fp_gemm8 fp_gemm16 fp_softmax fp_layernorm fp_gelu fp_convert fp_chain fp_rules fp_interrupt \
	fp_debug_halt fp_reduce fp_nlu_convert fp_nlu_corners fp_rate
TOP_TESTS_FP_LARGE := fp_gemm8_target
TOP_TESTS_RATE := dma_port_rate

TOP_TESTS_COMMON := $(TOP_TESTS_BASE) $(TOP_TESTS_KERNELS) $(TOP_TESTS_POWER) $(TOP_TESTS_MESH) $(TOP_TESTS_DEBUG)
TOP_TESTS_COMMON += $(TOP_TESTS_GATING)
TOP_TESTS_COMMON += $(TOP_TESTS_VECTOR)
TOP_TESTS_COMMON += $(TOP_TESTS_VLSU)
TOP_TESTS_COMMON += $(TOP_TESTS_START)
TOP_TESTS_COMMON += $(TOP_TESTS_RESET)
TOP_TESTS_COMMON += $(TOP_TESTS_LOAD)
TOP_TESTS_COMMON += $(TOP_TESTS_RULES)
TOP_TESTS_COMMON += $(TOP_TESTS_FP)
TOP_TESTS_COMMON += $(TOP_TESTS_RATE)
TOP_TESTS_small := $(TOP_TESTS_COMMON) $(addprefix random_,$(TOP_RANDOM_SEEDS_small)) \
	$(addprefix random_errors_,$(TOP_ERROR_SEEDS_small))

# Tests of logic that each cluster, core or hart has once and that the small
# build exercises exactly as the large one does: power and Q-channel control
# of one cluster, run control, abstract commands and counters of one hart,
# the block reset, the serial store path, blocking loads behind a vector
# instruction in write-back, one cluster's host interrupt and the test
# enable, which opens each clock gate alike. make test runs them on
# the small build only, and make test-top-release adds their large-build runs. The
# random programs exercise one hart at a time, so make test runs them on the
# small build, and make test-top-release on the large one too. Every other
# test, apart from those of TOP_TESTS_SAME_PER_BUILD below, runs on both
# builds.
TOP_TESTS_SAME_PER_CLUSTER := qchannel_stop qchannel_deny_event qchannel_deny_error qchannel_power_request \
	qchannel_fetch_enable qchannel_vector power_barrier power_barrier_activity wfi_doorbell wfi_interrupt \
	wfi_bus_error power_store_error debug_run_control debug_registers debug_step debug_sba debug_barrier_halt \
	debug_vector_halt debug_ndmreset debug_stopped_cluster debug_qchannel_halted counters_software \
	counters_vector_stall counters_gated counters_abstract block_reset serial_store fence_vector_store vector_wait_load \
	qchannel_barrier_dma reset_qchannel_boot reset_qchannel_ndmreset reset_qchannel_exit reset_qchannel_in_ndmreset \
	qchannel_drain_limit irq_set_clear counters_wrap gating_test_enable $(TOP_TESTS_RULES) \
	fp_gelu fp_convert fp_rules fp_nlu_corners fp_interrupt fp_debug_halt
# The lane request timing of one vector unit and the AXI bridge's limits are
# the same in both builds, so these too run on the large build only in
# make test-top-release
TOP_TESTS_SAME_PER_BUILD := vlsu_timing axi_outstanding
# fp_gemm8_target runs the FP8 GEMM program with every check of fp_gemm8 on
# the large build, and the other floating-point programs load each lane as in
# the small build, so their large-build runs wait for make test-top-release.
# The four-lane order of vfredsum.vs is also checked by make test-vector.
TOP_TESTS_FP_RELEASE := fp_gemm8 fp_nlu_convert fp_gemm16 fp_softmax fp_layernorm fp_chain fp_reduce fp_rate
TOP_RELEASE_RANDOM_SEEDS_large := $(TOP_RANDOM_SEEDS_large)
TOP_RELEASE_ERROR_SEEDS_large := $(TOP_ERROR_SEEDS_large)
TOP_TESTS_ALL_large := $(TOP_TESTS_COMMON) $(TOP_TESTS_KERNELS_LARGE) $(TOP_TESTS_FP_LARGE) \
	$(addprefix random_,$(TOP_RANDOM_SEEDS_large)) \
	$(addprefix random_errors_,$(TOP_ERROR_SEEDS_large))
TOP_TESTS_RELEASE_large := $(TOP_TESTS_SAME_PER_CLUSTER) $(TOP_TESTS_SAME_PER_BUILD) $(TOP_TESTS_FP_RELEASE) \
	$(addprefix random_,$(TOP_RELEASE_RANDOM_SEEDS_large)) \
	$(addprefix random_errors_,$(TOP_RELEASE_ERROR_SEEDS_large))
TOP_TESTS_large := $(filter-out $(TOP_TESTS_RELEASE_large),$(TOP_TESTS_ALL_large))

# Failing tests that stay in the suite as known issues, one per line:
# kind, build and test name, then the reason
TOP_KNOWN_FAILURES := dv/tests/known_failures.txt

TOP_TESTS := test-top
TEST_TARGETS += $(TOP_TESTS)

TOP_PROGRAMS := $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,softmax tiles ordering traffic qchannel))
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,power_barrier power_barrier_dma power_remote power_vector \
	wfi_wake))
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,debug_target counters counters_wrap host_irq))
TOP_PROGRAMS += $(SW_BUILD)/top/gemm.elf
TOP_MESH_PROGRAMS := mesh_traffic mesh_fetch dma_queue mesh_vector mesh_bank mesh_stop mesh_order mesh_dma mesh_drain \
	mesh_epoch
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_MESH_PROGRAMS) reset_refill))
TOP_PROGRAMS += $(SW_BUILD)/top/gating.elf
TOP_VECTOR_PROGRAMS := vector_ops vector_chain
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_VECTOR_PROGRAMS)))
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,fence_vector_store.elf vlsu_timing.elf vector_wait_load.elf)
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,boot_address.elf serial_store.elf)
TOP_PROGRAMS += $(SW_BUILD)/top/load_use.elf
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_TESTS_RULES)))
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,dma_random.elf qchannel_clusters.elf barrier_dma_align.elf axi_outstanding.elf \
	dma_port_rate.elf)
TOP_FP_PROGRAMS := fp_gemm8 fp_gemm16 fp_softmax fp_layernorm fp_gelu fp_convert fp_chain fp_rules fp_stream fp_reduce \
	fp_nlu_convert fp_nlu_corners fp_rate
TOP_PROGRAMS += $(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_FP_PROGRAMS)))
TOP_RANDOM_ELFS := $(sort $(foreach seed,$(TOP_RANDOM_SEEDS_large) $(TOP_RANDOM_SEEDS_small), \
	$(TOP_BUILD)/random/random_$(seed).elf) $(foreach seed,$(TOP_ERROR_SEEDS_large) $(TOP_ERROR_SEEDS_small), \
	$(TOP_BUILD)/random/random_errors_$(seed).elf))

TOP_HARNESS_SOURCES := $(wildcard dv/harness/*.cpp)
TOP_HEADERS := $(wildcard dv/harness/*.h dv/model/*.h)
TOP_RTL := $(shell find rtl -name '*.sv' -o -name '*.f')

# The reference model does not depend on the build size, so both harnesses
# link the library that test-refmodel builds anyway
TOP_MODEL_LIB := $(REFMODEL_BUILD)/libfm_model.a

# The harness code and the model's cycle code compile at -O1 through
# VERILATOR_MAKEFLAGS. The model's cold code (construction, the first settle
# and the registration of every coverage point) compiles at -O0, because at
# -O1 the coverage registration of one cluster takes minutes. The top's
# elaboration checks of its size parameters stay errors under -Wno-fatal.
TOP_VERILATOR_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR -Werror-USERFATAL \
	--prefix Vfm_dut -o Vfm_dut $(VERILATOR_COVERAGE)
top_small_large := 0
top_small_small := 1
top_cflags = -std=c++17 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/model \
	-DFM_SMALL=$(top_small_$(1))
top_trace_sv := $(if $(filter 1,$(TOP_TRACE)),$(addprefix dv/harness/,fm_dv_commit_monitor.sv \
	fm_dv_vector_store_monitor.sv fm_dv_trace_bind.sv))
top_trace_define := $(if $(filter 1,$(TOP_TRACE)),-DFM_DV_TRACE)
top_waves_flags := $(if $(filter 1,$(TOP_WAVES)),--trace-fst)
top_waves_define := $(if $(filter 1,$(TOP_WAVES)),-DFM_WAVES)
top_power_sv := $(addprefix dv/harness/,fm_dv_gate_monitor.sv fm_dv_wake_monitor.sv fm_dv_issue_monitor.sv fm_dv_sync_monitor.sv \
	fm_dv_power_bind.sv)
# The debug module's port monitor rides with the power monitors, which every build has
top_power_sv += dv/harness/fm_dv_debug_monitor.sv dv/harness/fm_dv_debug_bind.sv
# So do the cycle profile monitors of the kernels and the lane request watch of
# the vector timing test
top_power_sv += $(addprefix dv/harness/,fm_dv_core_monitor.sv fm_dv_vector_monitor.sv fm_dv_lane_monitor.sv \
	fm_dv_profile_bind.sv)
# And the request watch of the reset tests
top_power_sv += dv/harness/fm_dv_reset_monitor.sv dv/harness/fm_dv_reset_bind.sv
# Every build holds the block's concurrent assertions off until the resets are in
top_power_sv += dv/harness/fm_dv_assert_control.sv
top_cover_sv := $(addprefix dv/harness/,fm_dv_cover_nlu.sv fm_dv_cover_cluster.sv fm_dv_cover_bind.sv)

.PHONY: test-top test-top-large test-top-small test-top-release top-harness

# The generated makefile links the model library without depending on it, and
# its VPATH finds the copy here, so both binaries go before its make to have a
# new library linked
$(TOP_BUILD)/top-%/Vfm_dut: $(TOP_RTL) $(top_trace_sv) $(top_power_sv) $(top_cover_sv) $(TOP_HARNESS_SOURCES) $(TOP_MODEL_LIB) $(TOP_HEADERS) mk/top.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(top_waves_flags) --Mdir $(@D)/obj -F rtl/fm.f $(top_trace_sv) $(top_power_sv) $(top_cover_sv) \
		--top-module fm_top -GSMALL=$(top_small_$*) \
		-CFLAGS "$(call top_cflags,$*) $(top_trace_define) $(top_waves_define)" \
		$(abspath $(TOP_HARNESS_SOURCES) $(TOP_MODEL_LIB)) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; exit 1)
	rm -f $@ $(@D)/obj/Vfm_dut
	$(MAKE) --no-print-directory -C $(@D)/obj -f Vfm_dut.mk $(VERILATOR_MAKEFLAGS) OPT_SLOW=-O0 \
		>> $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)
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

# Every test is a target of its own, so the tests of both builds run as
# parallel jobs. A test passes only with exit status 0 and its PASS line.
# The verdict file holds pass, fail or known (a failure listed in
# TOP_KNOWN_FAILURES), and the log tail is shown for the other failures.
TOP_RESULTS_large := $(patsubst %,$(TOP_BUILD)/top-large/%.result,$(TOP_TESTS_large))
TOP_RESULTS_small := $(patsubst %,$(TOP_BUILD)/top-small/%.result,$(TOP_TESTS_small))
TOP_RESULTS_RELEASE_large := $(patsubst %,$(TOP_BUILD)/top-large/%.result,$(TOP_TESTS_RELEASE_large))

define top_run_one
	@mkdir -p $(@D)/cover $(COVERAGE_DATA)/top-$(1)
	@log=$(@D)/$*.log; cover=$(@D)/cover/$*.txt; rm -f $@ $$cover $(COVERAGE_DATA)/top-$(1)/$*.dat; \
	if $(@D)/Vfm_dut +test=$* +seed=$(TOP_SEED) +sw=$(SW_BUILD) +random=$(TOP_BUILD)/random \
	    +cover=$$cover $(call coverage_file,top-$(1)/$*) \
	    +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 > $$log 2>&1 \
	    && grep -qE "^top $(1) $* seed=[0-9]+: PASS" $$log; then verdict=pass; \
	elif grep -qE "^top $(1) $*( |$$)" $(TOP_KNOWN_FAILURES); then verdict=known; \
	else verdict=fail; fi; \
	grep -E "^top $(1) $* seed=[0-9]+: (PASS|FAIL)" $$log \
	  || echo "top $(1) $* seed=$(TOP_SEED): FAIL no result line, see $$log"; \
	if [ $$verdict = fail ]; then tail -n 15 $$log | sed 's/^/  | /'; fi; \
	echo $$verdict > $@
endef

$(TOP_RESULTS_large) $(TOP_RESULTS_RELEASE_large): $(TOP_BUILD)/top-large/%.result: $(TOP_BUILD)/top-large/Vfm_dut $(TOP_PROGRAMS) \
		$(TOP_RANDOM_ELFS) FORCE
	$(call top_run_one,large)

$(TOP_RESULTS_small): $(TOP_BUILD)/top-small/%.result: $(TOP_BUILD)/top-small/Vfm_dut $(TOP_PROGRAMS) \
		$(TOP_RANDOM_ELFS) FORCE
	$(call top_run_one,small)

# Counts the verdict files in $(2), gathers each build's cover counts in test
# order and prints the closing line for $(1). A verdict file that is missing
# or holds anything else counts as a failure.
define top_summary
	@pass=0; fail=0; known=0; \
	for result in $(2); do \
	  verdict=$$(cat $$result 2>/dev/null); \
	  case "$$verdict" in \
	    pass) pass=$$((pass + 1)) ;; \
	    known) fail=$$((fail + 1)); known=$$((known + 1)) ;; \
	    *) fail=$$((fail + 1)) ;; \
	  esac; \
	done; \
	rm -f $(addsuffix cover.txt,$(sort $(dir $(2)))); \
	for result in $(2); do \
	  name=$${result##*/}; cover=$${result%/*}/cover/$${name%.result}.txt; \
	  if [ -f $$cover ]; then cat $$cover >> $${result%/*}/cover.txt; fi; \
	done; \
	echo "$(1): $$pass passed, $$fail failed"; \
	if [ $$known -ne 0 ]; then echo "$(1): $$known of the failures are known issues in $(TOP_KNOWN_FAILURES)"; fi; \
	test $$fail -eq $$known
endef

test-top: $(TOP_RESULTS_large) $(TOP_RESULTS_small)
	$(call top_summary,top,$^)

test-top-large: $(TOP_RESULTS_large)
	$(call top_summary,top,$^)

test-top-small: $(TOP_RESULTS_small)
	$(call top_summary,top,$^)

# Before a release: every top-level test on both builds, with every random seed
test-top-release: $(TOP_RESULTS_large) $(TOP_RESULTS_RELEASE_large) $(TOP_RESULTS_small)
	$(call top_summary,top,$^)

# The mesh, DMA and reset programs share their synchronization routines
$(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_MESH_PROGRAMS))): dv/tests/cases/top/mesh_common.inc

# The counter programs share their snapshot macros
$(addprefix $(SW_BUILD)/top/,counters.elf counters_wrap.elf): dv/tests/cases/top/counters.inc

# The vector programs share their case loop and synchronization
$(addprefix $(SW_BUILD)/top/,$(addsuffix .elf,$(TOP_VECTOR_PROGRAMS))): dv/tests/cases/top/vector_common.inc
