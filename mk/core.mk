# Scalar core testbench, its program suite and random programs

CORE_BUILD := $(BUILD)/core
SW_BUILD ?= $(BUILD)/sw
CORE_SIM := $(CORE_BUILD)/obj/tb_core
CORE_SEEDS ?= 1,2,3
CORE_RANDOM_SEEDS ?= 1 2 3 4

# bus_error needs the DMA and a real posted-store latency, so it runs at the
# cluster level instead
CORE_CASES := $(filter-out %/bus_error.S,$(wildcard dv/tests/cases/core/*.S)) \
	$(wildcard dv/tests/cases/core_directed/*.S)
CORE_ELFS := $(patsubst dv/tests/cases/%.S,$(SW_BUILD)/%.elf,$(CORE_CASES)) \
	$(patsubst dv/tests/cases/%.S,$(SW_BUILD)/%.qemu.elf,$(CORE_CASES))
CORE_RTL := $(shell sed 's|^|rtl/common/|' rtl/common/common.f) $(addprefix rtl/core/,$(shell cat rtl/core/core.f))

# Random programs are generated into the build folder and built like the others
CORE_RANDOM_ROOT := $(CORE_BUILD)/cases
CORE_RANDOM_CASES := $(foreach seed,$(CORE_RANDOM_SEEDS),$(CORE_RANDOM_ROOT)/core_random/random_$(seed).S)
CORE_RANDOM_ELFS := $(foreach seed,$(CORE_RANDOM_SEEDS),$(SW_BUILD)/core_random/random_$(seed).elf \
	$(SW_BUILD)/core_random/random_$(seed).qemu.elf)
CORE_SW_FLAGS = -march=rv32imc_zve32x -mabi=ilp32 -nostdlib -O2 -ffreestanding -static -g -Idv/sw -Wall \
	-Wl,--no-warn-rwx-segments -T dv/sw/fm_dram.ld dv/sw/crt0.S dv/sw/fm_libc.c
CORE_SW_DEPS := dv/sw/crt0.S dv/sw/fm_libc.c dv/sw/fm_test.h dv/sw/fm_dram.ld mk/core.mk

.PHONY: test-core
.SECONDARY: $(CORE_RANDOM_CASES)

$(CORE_SIM): $(CORE_RTL) dv/tb/core/tb_core.sv mk/core.mk
	@mkdir -p $(CORE_BUILD)
	$(VERILATOR) $(VERILATOR_BINARY) --assert --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style -F rtl/common/common.f -F rtl/core/core.f dv/tb/core/tb_core.sv \
		--top-module tb_core -Mdir $(CORE_BUILD)/obj -o tb_core > $(CORE_BUILD)/build.log 2>&1 \
		|| (tail -n 30 $(CORE_BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(CORE_BUILD)/obj -f Vtb_core.mk $(VERILATOR_MAKEFLAGS) \
		>> $(CORE_BUILD)/build.log 2>&1 || (tail -n 30 $(CORE_BUILD)/build.log; exit 1)

$(CORE_RANDOM_ROOT)/core_random/random_%.S: dv/tb/core/gen_random.py
	$(PYTHON) dv/tb/core/gen_random.py --seed $* -o $@

$(SW_BUILD)/core_random/%.qemu.elf: $(CORE_RANDOM_ROOT)/core_random/%.S $(CORE_SW_DEPS)
	@mkdir -p $(dir $@)
	riscv64-unknown-elf-gcc $(CORE_SW_FLAGS) -DFM_TARGET_QEMU $< -o $@

$(SW_BUILD)/core_random/%.elf: $(CORE_RANDOM_ROOT)/core_random/%.S $(CORE_SW_DEPS)
	@mkdir -p $(dir $@)
	riscv64-unknown-elf-gcc $(CORE_SW_FLAGS) $< -o $@

test-core: $(CORE_SIM) $(CORE_ELFS) $(CORE_RANDOM_ELFS)
	$(PYTHON) dv/tb/core/run_core_tests.py $(CORE_CASES) $(CORE_RANDOM_CASES) --sim $(CORE_SIM) \
		--sw $(SW_BUILD) --work $(CORE_BUILD)/tests --seeds $(CORE_SEEDS) --jobs $(JOBS) \
		--coverage $(COVERAGE_DATA)/core \
		--cases-root dv/tests/cases --cases-root $(CORE_RANDOM_ROOT)

TEST_TARGETS += test-core
