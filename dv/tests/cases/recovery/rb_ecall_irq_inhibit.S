  # an ecall whose handler opens interrupts at once, with mcountinhibit.IR set, so the interrupt
  # entry follows the ecall entry with minstret standing still
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  la t0, rb_vector
  csrw mtvec, t0
  li t0, 4
  csrs mcountinhibit, t0
  li t0, 0x800
  csrs mie, t0
  li s0, 0x40000020
  li t0, 1
  sd t0, 0(s0)
  li s4, 0
  li s5, 0
  .rept 10
  addi s6, s6, 1
  .endr

  ecall
  .rept 20
  addi s6, s6, 1
  .endr
  .globl rb_flip_point
rb_flip_point:
  nop
  .rept 20
  addi s6, s6, 1
  .endr

  li t0, 4
  csrc mcountinhibit, t0
  la t0, cw_trap_vector
  csrw mtvec, t0
  li t0, 1
  bne s4, t0, 1f
  bne s5, t0, 1f
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
1:
  li a0, 1
  j cw_exit

  .align 2
rb_vector:
  csrr t3, mcause
  bltz t3, rb_interrupt

  # ecall: keep mepc, let the pending interrupt in, return past the ecall in machine mode with
  # interrupts closed, because the nested mret left MPP at user
  csrr s7, mepc
  csrsi mstatus, 8
  csrci mstatus, 8
  addi s4, s4, 1
  addi s7, s7, 4
  csrw mepc, s7
  li t3, 0x80
  csrc mstatus, t3
  li t3, 0x1800
  csrs mstatus, t3
  mret

rb_interrupt:
  li t3, 0x800
  csrc mie, t3
  addi s5, s5, 1
  mret
