  # lr/sc reservations across two rollbacks: one sc must succeed after the restore, one must fail
  .option norvc
  .text
  .globl main
main:
  la a0, rb_word
  li s0, 0x50001000
  li t2, 42
  li s3, 0

  # reservation taken before the checkpoint is restored with it
  lr.d t0, (a0)
  sd t2, 0(s0)
  .rept 20
  addi s3, s3, 1
  .endr
  .globl rb_flip_succeed
rb_flip_succeed:
  nop
  .rept 20
  addi s3, s3, 1
  .endr
  sc.d t1, t2, (a0)
  bnez t1, 1f
  .rept 300
  addi s3, s3, 1
  .endr

  # reservation consumed before the checkpoint stays consumed
  lr.d t0, (a0)
  addi t2, t2, 1
  sc.d t1, t2, (a0)
  bnez t1, 2f
  sd t2, 8(s0)
  .rept 20
  addi s3, s3, 1
  .endr
  .globl rb_flip_fail
rb_flip_fail:
  nop
  .rept 20
  addi s3, s3, 1
  .endr
  addi t2, t2, 1
  sc.d t1, t2, (a0)
  beqz t1, 3f

  ld t4, 0(a0)
  li t5, 43
  bne t4, t5, 4f
  li a0, 0
  ret
1:
  li a0, 1
  j cw_exit
2:
  li a0, 2
  j cw_exit
3:
  li a0, 3
  j cw_exit
4:
  li a0, 4
  j cw_exit

  .data
  .align 3
rb_word:
  .dword 7
