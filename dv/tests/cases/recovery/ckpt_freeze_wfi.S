  # a run of wfi, each woken by an external pulse with mstatus.MIE clear, across an interval checkpoint
  .text
  .globl main
main:
  li t0, 0x800
  csrs mie, t0
  .globl rb_wfi_chain
rb_wfi_chain:
  .rept 300
  wfi
  .endr
  .globl rb_wfi_chain_end
rb_wfi_chain_end:
  nop
  csrc mie, t0
  li a0, 0
  ret
