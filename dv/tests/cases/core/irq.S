#include "test.h"

#define IRQ_SOFT 1
#define IRQ_TIMER 2
#define IRQ_EXT 4

  .text
  .globl test_main
test_main:
  la t0, handler
  csrw mtvec, t0
  li s0, DEV_IRQ_CTRL
  la s1, causes
  li s2, 0
  li t0, 0x888
  csrw mie, t0

  # wfi wakes on a pending enabled interrupt without taking it
  li t0, IRQ_SOFT
  sd t0, 0(s0)
  wfi
  EXPECT(s2, 0)
  # enabling mie takes it
  csrsi mstatus, 8
  nop
  nop
  EXPECT(s2, 1)
  csrci mstatus, 8

  # priority: external, software, timer
  li t0, IRQ_SOFT | IRQ_TIMER | IRQ_EXT
  sd t0, 0(s0)
  ld t0, 0(s0)
  csrsi mstatus, 8
  nop
  nop
  nop
  nop
  csrci mstatus, 8
  EXPECT(s2, 4)
  la t1, causes
  ld t2, 8(t1)
  li t3, 0x800000000000000b
  bne t2, t3, bad
  ld t2, 16(t1)
  li t3, 0x8000000000000003
  bne t2, t3, bad
  ld t2, 24(t1)
  li t3, 0x8000000000000007
  bne t2, t3, bad

  # vectored mode
  la t0, vectors
  ori t0, t0, 1
  csrw mtvec, t0
  li t0, IRQ_TIMER
  sd t0, 0(s0)
  csrsi mstatus, 8
  nop
  nop
  csrci mstatus, 8
  EXPECT(s2, 5)
  EXPECT(s3, 7)

  # interrupts landing on loads, amos, multiplies and divides
  la t0, handler
  csrw mtvec, t0
  la a0, storm_data
  addi a4, a0, 8
  li a1, 0
  li a2, 0
  li a3, 20
  csrsi mstatus, 8
storm:
  li t0, IRQ_SOFT
  sd t0, 0(s0)
  ld t1, 0(a0)
  addi t2, a1, 3
  div t3, t1, t2
  amoadd.d t0, t2, (a4)
  mul t1, t3, t2
  add a2, a2, t1
  ld t1, 8(a0)
  add a2, a2, t1
  addi a1, a1, 1
  blt a1, a3, storm
  csrci mstatus, 8
  EXPECT(s2, 25)
  li t0, 21839
  bne a2, t0, bad

  # user mode takes interrupts with mie clear
  la t0, handler
  csrw mtvec, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret
user_code:
  li t0, IRQ_EXT
  sd t0, 0(s0)
1:
  li t1, 26
  blt s2, t1, 1b
  ecall
  j bad

bad:
  li gp, 1
  j fail

  .align 2
handler:
  csrr t5, mcause
  bltz t5, 1f
  # ecall from user mode ends the test
  li t6, 8
  bne t5, t6, bad
  EXPECT(s2, 26)
  PASS
1:
  slli t6, s2, 3
  add t6, t6, s1
  sd t5, 0(t6)
  addi s2, s2, 1
  # drop the line that was taken
  andi t5, t5, 0xf
  li t6, 11
  li t4, IRQ_EXT
  beq t5, t6, 2f
  li t6, 3
  li t4, IRQ_SOFT
  beq t5, t6, 2f
  li t4, IRQ_TIMER
2:
  ld t6, 0(s0)
  not t4, t4
  and t6, t6, t4
  sd t6, 0(s0)
  ld t6, 0(s0)
  mret

  .align 6
  .option push
  .option norvc
vectors:
  j bad
  j bad
  j bad
  j bad
  j bad
  j bad
  j bad
  j timer_vector
  j bad
  j bad
  j bad
  j bad
  .option pop
timer_vector:
  csrr s3, mcause
  andi s3, s3, 0xf
  addi s2, s2, 1
  sd zero, 0(s0)
  ld t6, 0(s0)
  mret

  .data
  .align 3
causes:
  .space 32 * 8
storm_data:
  .dword 1000, 0
