  # a loop that never touches s11, so a flip there shows only in the state signature
  .text
  .globl main
main:
  li t0, 0
  li t1, 600
1:
  addi t0, t0, 3
  xor t2, t0, t1
  addi t1, t1, -1
  bnez t1, 1b
  bnez s11, 2f
  li a0, 0
  ret
2:
  li a0, 1
  j cw_exit
