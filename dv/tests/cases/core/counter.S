#include "test.h"

  .text
  .globl test_main
test_main:
  # running counter, including a read into x0
  li s6, 40
  li a1, 0
1:
  csrr a0, cycle
  bltu a0, a1, bad
  csrr a1, mcycle
  bltu a1, a0, bad
  csrrs zero, mcycle, zero
  csrr a2, time
  csrr a3, mip
  addi s6, s6, -1
  bnez s6, 1b

  # a write by the reading instruction wins over the read value
  li t0, 0x100000
  csrrw a4, mcycle, t0
  bltu a4, a1, bad
  csrr a5, mcycle
  bltu a5, t0, bad
  addi t2, t0, 64
  bgeu a5, t2, bad

  # inhibited counter
  csrwi mcountinhibit, 1
  csrr s8, mcycle
  bltu s8, a5, bad
  li s6, 30
2:
  csrr a0, cycle
  bne a0, s8, bad
  csrr a1, mcycle
  bne a1, s8, bad
  csrrs zero, cycle, zero
  addi s6, s6, -1
  bnez s6, 2b
  li t0, 0x200000
  csrw mcycle, t0
  csrr a0, mcycle
  EXPECT(a0, 0x200000)
  csrr a1, cycle
  EXPECT(a1, 0x200000)
  li s6, 30
3:
  csrr a0, mcycle
  EXPECT(a0, 0x200000)
  addi s6, s6, -1
  bnez s6, 3b

  # counting again
  csrwi mcountinhibit, 0
  li s6, 40
4:
  csrr a1, mcycle
  bltu a1, a0, bad
  csrr a0, cycle
  bltu a0, a1, bad
  addi s6, s6, -1
  bnez s6, 4b
  PASS

bad:
  li gp, 1
  j fail
