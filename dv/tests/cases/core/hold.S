#include "test.h"

  .text
  .globl test_main
test_main:
  la t0, handler
  csrw mtvec, t0
  li s0, DEV_IRQ_CTRL
  li s1, 0
  li s2, 0
  li a0, 0
  li t0, 8
  csrw mie, t0
  csrsi mstatus, 8

  # input reads in a tight loop, the testbench holds some of them
  li s6, 120
1:
  csrr a1, mcycle
  bltu a1, a0, bad
  addi s3, s3, 1
  csrr a2, time
  csrr a4, mip
  csrr a0, cycle
  bltu a0, a1, bad
  addi s6, s6, -1
  bnez s6, 1b

  csrci mstatus, 8
  PASS

bad:
  li gp, 1
  j fail

  .align 2
handler:
  sd zero, 0(s0)
  ld zero, 0(s0)
  addi s1, s1, 1
  mret

  .section .entry.debug, "ax"
  .globl debug_entry
debug_entry:
  sd zero, 0(s0)
  ld zero, 0(s0)
  addi s2, s2, 1
  dret
