/* Programs that boot from the L2 scratchpad (BOOT_ADDR = 0x1C00_0000) */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  l2 (rwx) : ORIGIN = 0x1C000000, LENGTH = 128K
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
  } > l2

  .rodata : ALIGN(64) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > l2

  .data : ALIGN(64) {
    __global_pointer$ = . + 0x800;
    *(.data .data.* .sdata .sdata.*)
  } > l2

  .bss (NOLOAD) : ALIGN(64) {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > l2

  /* One 4 KiB stack per hart below the top of the region */
  fm_stack_top = ORIGIN(l2) + LENGTH(l2);
  fm_stack_bytes = 1024;
  ASSERT(. <= fm_stack_top - 16 * fm_stack_bytes, "program overlaps the stacks")
}
