OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  itcm (rx) : ORIGIN = 0x80000000, LENGTH = 64K
  dtcm (rw) : ORIGIN = 0x80010000, LENGTH = 64K
}

SECTIONS
{
  .text : {
    *(.text.start)
    *(.text*)
    . = 0x800;
    *(.entry.debug)
  } > itcm
  .rodata : { *(.rodata*) } > itcm
  .tohost : { *(.tohost) } > dtcm
  .data : { *(.data*) *(.sdata*) } > dtcm
  .bss : { *(.bss*) *(.sbss*) } > dtcm
  _stack_top = ORIGIN(dtcm) + LENGTH(dtcm);
}
