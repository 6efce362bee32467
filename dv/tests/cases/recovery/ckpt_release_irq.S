  # wfi after one to six nops with external interrupts enabled, so that some interval boundaries
  # fall before a waiting wfi, where an interrupt raised in the freeze is taken in the release cycle
  .option norvc
  .text
  .globl main
main:
  la t0, release_vector
  csrw mtvec, t0
  li t6, 0
  li t0, 0x800
  csrs mie, t0
  csrsi mstatus, 8

  .rept 40
  .irp fill, 1, 2, 3, 4, 5, 6
  .rept \fill
  nop
  .endr
  wfi
  .endr
  .endr
  csrci mstatus, 8
  csrc mie, t0
  la t1, cw_trap_vector
  csrw mtvec, t1
  li a0, 1
  beqz t6, 1f
  li a0, 0
1:
  ret

  .align 2
release_vector:
  addi t6, t6, 1
  mret
