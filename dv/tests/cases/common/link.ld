OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  itcm (rx) : ORIGIN = 0x80000000, LENGTH = 64K
  dtcm (rw) : ORIGIN = 0x80010000, LENGTH = 64K
}

SECTIONS
{
  .text.init : { KEEP(*(.text.init)) } > itcm

  /* debug entry sits at the reset value of DEBUG_ADDR */
  .text.debug 0x80000800 : { KEEP(*(.text.debug)) } > itcm

  .text : { *(.text .text.*) } > itcm

  /* whole words at the end, because the spike loader rejects a ragged segment tail */
  .rodata : ALIGN(8)
  {
    *(.rodata .rodata.* .srodata .srodata.*)
    LONG(0)
    . = ALIGN(8);
  } > itcm

  .data : ALIGN(8)
  {
    KEEP(*(.tohost))
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
    . = ALIGN(8);
  } > dtcm

  .bss (NOLOAD) : ALIGN(8)
  {
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
  } > dtcm

  __stack_top = ORIGIN(dtcm) + LENGTH(dtcm);
}
