  # an amo and a load of the same dtcm word within three cycles, with the amo data flipped twice
  .option norvc
  .text
  .globl main
main:
  la a0, rb_word
  li t1, 5
  li s6, 0
  .rept 8
  nop
  .endr

  .globl rb_store_flip
rb_store_flip:
  addi s6, s6, 1
  nop
  nop
  amoadd.d t2, t1, (a0)
  ld t3, 0(a0)
  add s7, t3, t2
  .rept 300
  addi s6, s6, 1
  .endr

  .globl rb_second_flip
rb_second_flip:
  addi s6, s6, 1
  nop
  nop
  amoadd.d t2, t1, (a0)
  ld t3, 0(a0)
  add s8, t3, t2
  .rept 100
  addi s6, s6, 1
  .endr

  ld t4, 0(a0)
  li t5, 10
  bne t4, t5, 1f
  li t5, 5
  bne s7, t5, 1f
  li t5, 15
  bne s8, t5, 1f
  li a0, 0
  ret
1:
  li a0, 1
  j cw_exit

  .data
  .align 3
rb_word:
  .dword 0
