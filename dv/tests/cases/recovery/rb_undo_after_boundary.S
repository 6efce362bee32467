  # a dtcm counter amo right after each forced checkpoint, a flip later in the same interval
  .text
  .globl main
main:
  la a0, rb_counter
  li s0, 0x50001000
  li t1, 1
  li s5, 20
1:
  sd s5, 0(s0)
  amoadd.d zero, t1, (a0)
  li t2, 12
2:
  addi t2, t2, -1
  bnez t2, 2b
  .globl rb_flip_point
rb_flip_point:
  nop
  li t2, 12
3:
  addi t2, t2, -1
  bnez t2, 3b
  addi s5, s5, -1
  bnez s5, 1b

  ld t3, 0(a0)
  li t4, 20
  bne t3, t4, 4f
  li a0, 0
  ret
4:
  li a0, 1
  j cw_exit

  .data
  .align 3
rb_counter:
  .dword 0
