  # long runs of back-to-back dtcm stores fill the undo log between checkpoints
  .text
  .globl main
main:
  la a0, rb_buffer
  li s5, 3
1:
  mv a1, a0
  .rept 4
  .set offset, 0
  .rept 250
  sd s5, offset(a1)
  .set offset, offset + 8
  .endr
  addi a1, a1, 2000
  .endr
  .globl rb_flip_point
rb_flip_point:
  addi s5, s5, -1
  bnez s5, 1b

  # every word holds the value of the last round
  mv a1, a0
  li t2, 1000
  li t3, 1
2:
  ld t4, 0(a1)
  bne t4, t3, 3f
  addi a1, a1, 8
  addi t2, t2, -1
  bnez t2, 2b
  li a0, 0
  ret
3:
  li a0, 1
  j cw_exit

  .bss
  .align 3
rb_buffer:
  .space 8000
