# Test programs: dv/tests/cases/**/*.S and *.c to build/sw/**/*.elf
#
# Every program is linked twice. NAME.elf ends through the DRAM test mailbox
# (model and RTL), NAME.qemu.elf through QEMU's virt test finisher. The two
# differ only in the exit routine, which the linker script places last.

SW_CC ?= riscv64-unknown-elf-gcc
SW_BUILD := $(BUILD)/sw
SW_DIR := dv/sw
SW_CASES_DIR := dv/tests/cases
SW_CFLAGS := -march=rv32imc_zve32x -mabi=ilp32 -nostdlib -O2 -ffreestanding -static -g \
	-I$(SW_DIR) -Wall -Wl,--no-warn-rwx-segments
SW_RUNTIME := $(SW_DIR)/crt0.S $(SW_DIR)/fm_libc.c
SW_DEPS := $(SW_RUNTIME) $(SW_DIR)/fm_test.h $(SW_DIR)/fm_dram.ld mk/sw.mk

SW_SOURCES := $(sort $(shell find $(SW_CASES_DIR) -name '*.S' -o -name '*.c' 2>/dev/null))
SW_NAMES := $(basename $(patsubst $(SW_CASES_DIR)/%,%,$(SW_SOURCES)))
SW_ELFS := $(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(SW_NAMES)) $(addsuffix .qemu.elf,$(SW_NAMES)))

.PHONY: sw

sw: $(SW_ELFS)

$(SW_BUILD)/%.qemu.elf: $(SW_CASES_DIR)/%.S $(SW_DEPS)
	@mkdir -p $(dir $@)
	$(SW_CC) $(SW_CFLAGS) -DFM_TARGET_QEMU -T $(SW_DIR)/fm_dram.ld $(SW_RUNTIME) $< -o $@

$(SW_BUILD)/%.qemu.elf: $(SW_CASES_DIR)/%.c $(SW_DEPS)
	@mkdir -p $(dir $@)
	$(SW_CC) $(SW_CFLAGS) -DFM_TARGET_QEMU -T $(SW_DIR)/fm_dram.ld $(SW_RUNTIME) $< -o $@

$(SW_BUILD)/%.elf: $(SW_CASES_DIR)/%.S $(SW_DEPS)
	@mkdir -p $(dir $@)
	$(SW_CC) $(SW_CFLAGS) -T $(SW_DIR)/fm_dram.ld $(SW_RUNTIME) $< -o $@

$(SW_BUILD)/%.elf: $(SW_CASES_DIR)/%.c $(SW_DEPS)
	@mkdir -p $(dir $@)
	$(SW_CC) $(SW_CFLAGS) -T $(SW_DIR)/fm_dram.ld $(SW_RUNTIME) $< -o $@

# The top-level programs also depend on the macros and routines they include
$(filter $(SW_BUILD)/top/%,$(SW_ELFS)): $(wildcard $(SW_CASES_DIR)/top/*.inc)
