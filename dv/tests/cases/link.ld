/* Bare-metal RVV programs on the QEMU virt machine */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
  } > RAM

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > RAM

  .data : ALIGN(8) {
    *(.data .data.* .sdata .sdata.*)
  } > RAM

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > RAM

  /* Test buffers start on a page of their own */
  .arena (NOLOAD) : ALIGN(4096) {
    *(.arena)
  } > RAM

  .stack (NOLOAD) : ALIGN(16) {
    . += 16K;
    __stack_top = .;
    . += 2K;
    __trap_stack_top = .;
  } > RAM

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.eh_frame*) }
}
