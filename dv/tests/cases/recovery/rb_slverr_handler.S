  # a device load that takes SLVERR, with a handler whose first instruction is a device store
  .option norvc
  .text
  .globl main
main:
  la t0, rb_handler
  csrw mtvec, t0
  li s0, 0x50001000
  li s1, 0x1234
  li s2, 0x50003000
  li s4, 0

  .globl rb_load
rb_load:
  ld s3, 0(s2)
  li t2, 1
  bne s4, t2, 1f

  la t0, cw_trap_vector
  csrw mtvec, t0
  li a0, 0
  ret
1:
  li a0, 1
  j cw_exit

  .align 2
rb_handler:
  sd s1, 0(s0)
  addi s4, s4, 1
  csrr t0, mcause
  li t1, 5
  bne t0, t1, 2f
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
2:
  ori a0, t0, 0x200
  j cw_exit
