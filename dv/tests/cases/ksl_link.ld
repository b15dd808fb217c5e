/* ========================================================================== */
/* ksl_link.ld : memory layout of the test programs                           */
/* ========================================================================== */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY {
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 64K
}

SECTIONS {
  .text.init 0x80000000 : { *(.text.init) } > ram
  .text.trap 0x80000100 : { *(.text.trap) } > ram
  .text : { *(.text*) } > ram
  . = ALIGN(0x1000);
  .data : { *(.data*) *(.rodata*) *(.sdata*) } > ram
  .bss : { *(.bss*) *(.sbss*) } > ram
  .code_copy 0x80008000 (NOLOAD) : { *(.code_copy) } > ram
  .tohost 0x8000F000 : { *(.tohost) } > ram
  stack_top = 0x8000E000;
}
