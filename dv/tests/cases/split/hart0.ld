OUTPUT_ARCH(riscv)
ENTRY(_start)

/* hart 0 owns one half of each tcm in split mode */
MEMORY
{
  itcm (rx) : ORIGIN = 0x80000000, LENGTH = 32K
  dtcm (rw) : ORIGIN = 0x80010000, LENGTH = 32K
}

SECTIONS
{
  .text.init : { KEEP(*(.text.init)) } > itcm

  /* debug entry at DEBUG_ADDR in this hart's half */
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
    __bss_begin = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > dtcm

  __stack_top = ORIGIN(dtcm) + LENGTH(dtcm);
}
