#include "test.h"

  .data
  .align 3
lock:
  .dword 0
counter:
  .dword 5
words:
  .dword 0x0000000100000002
  .dword 0

  .text
  .globl test_main
test_main:
  la s0, lock
  la s1, counter
  la s2, words
  addi tp, s2, 4
  # lr and sc
  lr.d a0, (s1)
  addi a0, a0, 1
  sc.d a1, a0, (s1)
  EXPECT(a1, 0)
  ld a2, 0(s1)
  EXPECT(a2, 6)
  sc.d a1, a0, (s1)
  EXPECT(a1, 1)
  lr.w a0, (s2)
  sc.w a1, a0, (tp)
  EXPECT(a1, 1)
  lr.w a0, (tp)
  addi a0, a0, 3
  sc.w a1, a0, (tp)
  EXPECT(a1, 0)
  lw a2, 4(s2)
  EXPECT(a2, 4)
  # every amo in both sizes
  li t0, 10
  amoswap.d t1, t0, (s0)
  amoadd.d t2, t0, (s0)
  amoxor.d t3, t0, (s0)
  li t0, 0xff
  amoor.d t4, t0, (s0)
  li t0, 0x0f
  amoand.d t5, t0, (s0)
  li t0, -4
  amomin.d t6, t0, (s0)
  li t0, 20
  amomax.d a3, t0, (s0)
  li t0, -1
  amominu.d a4, t0, (s0)
  li t0, 2
  amomaxu.d a5, t0, (s0)
  ld a6, 0(s0)
  li t0, -7
  amoswap.w a7, t0, (s2)
  amoadd.w s3, t0, (s2)
  amoxor.w s4, t0, (tp)
  amoand.w s5, t0, (s2)
  amoor.w s6, t0, (tp)
  amomin.w s7, t0, (s2)
  amomax.w s8, t0, (tp)
  amominu.w s9, t0, (s2)
  amomaxu.w s10, t0, (tp)
  ld s11, 0(s2)
  # a small counter loop with lr and sc
  li t1, 0
  li t2, 8
retry:
  lr.d t3, (s1)
  addi t3, t3, 1
  sc.d t4, t3, (s1)
  bnez t4, retry
  addi t1, t1, 1
  blt t1, t2, retry
  ld t5, 0(s1)
  EXPECT(t5, 14)
  # amo result used at once
  li t0, 1
  amoadd.d t1, t0, (s1)
  addi t1, t1, 1
  EXPECT(t1, 15)
  PASS
