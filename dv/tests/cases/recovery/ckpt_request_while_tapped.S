  # device stores after straight-line runs of changing length, so a periodic boundary
  # falls right before a store in some of them
  .text
  .globl main
main:
  li s0, 0x50001000
  li s1, 0
  .rept 246
  addi s1, s1, 1
  .endr
  li t0, 0
  sd t0, 0(s0)
  .rept 247
  addi s1, s1, 1
  .endr
  li t0, 1
  sd t0, 0(s0)
  .rept 248
  addi s1, s1, 1
  .endr
  li t0, 2
  sd t0, 0(s0)
  .rept 249
  addi s1, s1, 1
  .endr
  li t0, 3
  sd t0, 0(s0)
  .rept 250
  addi s1, s1, 1
  .endr
  li t0, 4
  sd t0, 0(s0)
  .rept 251
  addi s1, s1, 1
  .endr
  li t0, 5
  sd t0, 0(s0)
  .rept 252
  addi s1, s1, 1
  .endr
  li t0, 6
  sd t0, 0(s0)
  .rept 253
  addi s1, s1, 1
  .endr
  li t0, 7
  sd t0, 0(s0)
  .rept 254
  addi s1, s1, 1
  .endr
  li t0, 8
  sd t0, 0(s0)
  .rept 255
  addi s1, s1, 1
  .endr
  li t0, 9
  sd t0, 0(s0)
  .rept 256
  addi s1, s1, 1
  .endr
  li t0, 10
  sd t0, 0(s0)
  .rept 257
  addi s1, s1, 1
  .endr
  li t0, 11
  sd t0, 0(s0)
  .rept 258
  addi s1, s1, 1
  .endr
  li t0, 12
  sd t0, 0(s0)
  .rept 259
  addi s1, s1, 1
  .endr
  li t0, 13
  sd t0, 0(s0)
  .rept 260
  addi s1, s1, 1
  .endr
  li t0, 14
  sd t0, 0(s0)
  .rept 261
  addi s1, s1, 1
  .endr
  li t0, 15
  sd t0, 0(s0)
  li a0, 0
  ret
