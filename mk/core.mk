# Scalar core testbench and its program suite

CORE_BUILD := $(BUILD)/core
SW_BUILD ?= $(BUILD)/sw
CORE_SIM := $(CORE_BUILD)/obj/tb_core
CORE_SEEDS ?= 1,2,3

# bus_error needs the DMA and a real posted-store latency, so it runs at the
# cluster level instead
CORE_CASES := $(filter-out %/bus_error.S,$(wildcard dv/tests/cases/core/*.S)) \
	$(wildcard dv/tests/cases/core_directed/*.S)
CORE_ELFS := $(patsubst dv/tests/cases/%.S,$(SW_BUILD)/%.elf,$(CORE_CASES)) \
	$(patsubst dv/tests/cases/%.S,$(SW_BUILD)/%.qemu.elf,$(CORE_CASES))
CORE_RTL := $(shell sed 's|^|rtl/common/|' rtl/common/common.f) $(addprefix rtl/core/,$(shell cat rtl/core/core.f))

.PHONY: test-core

$(CORE_SIM): $(CORE_RTL) dv/tb/core/tb_core.sv mk/core.mk
	@mkdir -p $(CORE_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style -F rtl/common/common.f -F rtl/core/core.f dv/tb/core/tb_core.sv \
		--top-module tb_core -Mdir $(CORE_BUILD)/obj --build -o tb_core

test-core: $(CORE_SIM) $(CORE_ELFS)
	$(PYTHON) dv/tb/core/run_core_tests.py $(CORE_CASES) --sim $(CORE_SIM) --sw $(SW_BUILD) \
		--work $(CORE_BUILD)/tests --seeds $(CORE_SEEDS) --jobs $(JOBS)

TEST_TARGETS += test-core
