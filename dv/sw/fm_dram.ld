/* Programs that boot from DRAM at the reset BOOT_ADDR */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  dram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
    /* The exit routine differs between the model and QEMU builds, so it goes
       last and is padded to keep every later address the same. */
    . = ALIGN(64);
    fm_exit_begin = .;
    KEEP(*(.fm_exit))
    . = fm_exit_begin + 64;
  } > dram

  .rodata : ALIGN(64) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > dram

  .data : ALIGN(64) {
    __global_pointer$ = . + 0x800;
    *(.data .data.* .sdata .sdata.*)
  } > dram

  .bss (NOLOAD) : ALIGN(64) {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > dram

  /* One 4 KiB stack per hart below the top of the region */
  fm_stack_top = ORIGIN(dram) + LENGTH(dram);
  fm_stack_bytes = 4096;
  ASSERT(. <= fm_stack_top - 16 * fm_stack_bytes, "program overlaps the stacks")
}
