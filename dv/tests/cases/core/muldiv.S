#include "test.h"

  .text
  .globl test_main
test_main:
  li a0, 0x7fffffffffffffff
  li a1, -3
  li a2, 0x123456789
  li a3, 0
  li a4, -1
  li a5, 0x8000000000000000
  mul s0, a0, a1
  mulh s1, a0, a1
  mulhsu s2, a1, a0
  mulhu s3, a0, a1
  mulw s4, a2, a1
  mul s5, a2, a2
  add s5, s5, s0
  mulh s6, a5, a5
  mulhu s7, a4, a4
  div t0, a2, a1
  divu t1, a2, a1
  rem t2, a2, a1
  remu t3, a2, a1
  div t4, a2, a3
  divu t5, a2, a3
  rem t6, a2, a3
  remu s8, a2, a3
  div s9, a5, a4
  rem s10, a5, a4
  divw s11, a2, a1
  divuw a6, a2, a1
  remw a7, a2, a1
  remuw a0, a2, a1
  divw a1, a5, a3
  li a3, 0xffffffff80000000
  li a4, -1
  divw a2, a3, a4
  remw a3, a3, a4
  # dependent chain through the multiplier
  li t0, 3
  mul t0, t0, t0
  mul t0, t0, t0
  addi t0, t0, 1
  EXPECT(t0, 82)
  li t1, 1000
  li t2, 7
  div t3, t1, t2
  rem t4, t1, t2
  mul t5, t3, t2
  add t5, t5, t4
  EXPECT(t5, 1000)
  PASS
