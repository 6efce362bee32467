#include "test.h"

#define DEBUG_REQ 8

  .text
  .globl test_main
test_main:
  la t0, handler
  csrw mtvec, t0
  li s0, DEV_IRQ_CTRL
  li s4, 0

  # halt request from machine mode
  li t0, DEBUG_REQ
  sd t0, 0(s0)
1:
  beqz s4, 1b
  EXPECT(s4, 1)
  srli t1, s5, 6
  andi t1, t1, 7
  EXPECT(t1, 3)
  andi t1, s5, 3
  EXPECT(t1, 3)
  srli t1, s5, 28
  EXPECT(t1, 4)

  # ebreak enters debug mode once ebreakm is set by the first entry, the handler steps over four bytes
  .word 0x00100073
  EXPECT(s4, 2)
  srli t1, s5, 6
  andi t1, t1, 7
  EXPECT(t1, 1)

  # debug registers are not reachable outside debug mode
  li a0, 0
  csrr t0, dscratch0
  EXPECT(a0, 2)
  li a0, 0
  dret
  EXPECT(a0, 2)

  # halt request from user mode returns to user mode
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret
user_code:
  li t0, DEBUG_REQ
  sd t0, 0(s0)
2:
  li t1, 3
  blt s4, t1, 2b
  ecall

  .align 2
handler:
  csrr a0, mcause
  li t6, 8
  beq a0, t6, user_done
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
user_done:
  EXPECT(s4, 3)
  andi t1, s5, 3
  EXPECT(t1, 0)
  PASS

  .section .entry.debug, "ax"
  .globl debug_entry
debug_entry:
  csrw dscratch0, t0
  li t0, DEV_IRQ_CTRL
  sd zero, 0(t0)
  ld zero, 0(t0)
  addi s4, s4, 1
  csrr s5, dcsr
  csrr s6, dpc
  li t0, 1 << 15
  csrs dcsr, t0
  srli t0, s5, 6
  andi t0, t0, 7
  addi t0, t0, -1
  bnez t0, 1f
  addi s6, s6, 4
  csrw dpc, s6
1:
  csrr t0, dscratch0
  dret
