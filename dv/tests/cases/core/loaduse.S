#include "test.h"

  .text
  .globl test_main
test_main:
  la s0, table
  li s1, 0x1122334455667788
  sd s1, 0(s0)
  li s2, -5
  sd s2, 8(s0)
  addi t0, s0, 16
  sd t0, 16(s0)

  # every consumer kind right behind a load
  ld a0, 0(s0)
  add a1, a0, a0
  lw a2, 8(s0)
  sub a3, zero, a2
  ld a4, 16(s0)
  ld a5, 0(a4)
  ld a6, 0(s0)
  sd a6, 24(s0)
  ld a7, 24(s0)
  bne a7, s1, bad
  lb t1, 8(s0)
  bltz t1, 1f
  j bad
1:
  lhu t2, 8(s0)
  mul t3, t2, t2
  lwu t4, 8(s0)
  divu t5, t4, t2
  la t0, 2f
  sd t0, 32(s0)
  ld t6, 32(s0)
  jalr ra, 0(t6)
  j bad
2:
  # one bubble between load and use, and two
  ld a0, 8(s0)
  nop
  add a1, a0, s1
  ld a2, 0(s0)
  nop
  nop
  xor a3, a2, a1

  # both operands from loads
  ld a4, 0(s0)
  ld a5, 8(s0)
  add a6, a4, a5
  slt a7, a5, a4

  # a younger write to the same register wins over the load
  ld s3, 0(s0)
  li s3, 7
  addi s4, s3, 1
  EXPECT(s4, 8)

  # csr, sc and amo results
  csrr a0, mscratch
  addi a1, a0, 3
  lr.d a2, (s0)
  sc.d a3, a2, (s0)
  addi a4, a3, 1
  li t0, 9
  amoadd.d a5, t0, (s0)
  add a6, a5, a5
  addi t1, s0, 8
  amoswap.w a7, t0, (t1)
  sub t1, a7, t0
  ld t2, 0(s0)
  srli t3, t2, 4
  PASS

bad:
  li gp, 1
  j fail

  .data
  .align 3
table:
  .zero 64
