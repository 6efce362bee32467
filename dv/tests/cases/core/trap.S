#include "test.h"

  .text
  .globl test_main
test_main:
  la t0, handler
  csrw mtvec, t0
  li s11, 0

  # illegal instructions
  .word 0x0000000b
  EXPECT(a0, 2)
  EXPECT(a1, 0x0000000b)
  .half 0
  EXPECT(a0, 2)
  EXPECT(a1, 0)
  csrr t0, 0x800
  EXPECT(a0, 2)
  csrw mhartid, t0
  EXPECT(a0, 2)
  csrr t0, dpc
  EXPECT(a0, 2)
  dret
  EXPECT(a0, 2)

  # environment calls and breakpoints
  ecall
  EXPECT(a0, 11)
  ebreak
  EXPECT(a0, 3)
  c.ebreak
  EXPECT(a0, 3)

  # misaligned accesses
  la s0, scratch
  lh t0, 1(s0)
  EXPECT(a0, 4)
  lw t0, 2(s0)
  EXPECT(a0, 4)
  ld t0, 4(s0)
  EXPECT(a0, 4)
  sh t0, 3(s0)
  EXPECT(a0, 6)
  sw t0, 6(s0)
  EXPECT(a0, 6)
  sd t0, 12(s0)
  EXPECT(a0, 6)
  addi t1, s0, 4
  amoadd.d t0, t0, (t1)
  EXPECT(a0, 6)
  lr.d t0, (t1)
  EXPECT(a0, 4)
  addi t1, s0, 2
  sc.w t0, t0, (t1)
  EXPECT(a0, 6)

  # access faults
  li t1, 0x100000000
  ld t0, 0(t1)
  EXPECT(a0, 5)
  sd t0, 0(t1)
  EXPECT(a0, 7)
  li t1, 0x30000000
  ld t0, 8(t1)
  EXPECT(a0, 5)
  sw t0, 4(t1)
  EXPECT(a0, 7)

  # instruction fetch outside the itcm
  la s11, 1f
  li t1, 0x30000000
  jr t1
1:
  EXPECT(a0, 1)
  EXPECT(a1, 0x30000000)
  la s11, 2f
  li t1, 0x100000004
  jalr t1
2:
  EXPECT(a0, 1)

  # user mode
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  csrw mcounteren, zero
  li t0, 0x200000
  csrs mstatus, t0
  la s11, back_in_m
  mret
back_in_m:
  EXPECT(a0, 8)
  li t0, 0x200000
  csrc mstatus, t0
  EXPECT(s1, 2)
  EXPECT(s2, 2)
  EXPECT(s3, 2)
  EXPECT(s4, 2)

  # Spike models the itcm and the device window as plain memory, so it is only compared up to here
  .globl spike_end
spike_end:
  la t1, test_main
  andi t1, t1, -8
  li a0, 0
  sd t0, 0(t1)
  EXPECT(a0, 7)
  li a0, 0
  amoswap.w t0, t0, (t1)
  EXPECT(a0, 7)
  li a0, 0
  lr.w t0, (t1)
  EXPECT(a0, 0)
  li a0, 0
  sc.w t2, t0, (t1)
  EXPECT(a0, 7)
  li t1, DEV_BASE
  li a0, 0
  amoadd.d t0, t0, (t1)
  EXPECT(a0, 7)
  li a0, 0
  lr.d t0, (t1)
  EXPECT(a0, 5)
  li a0, 0
  sc.d t0, t0, (t1)
  EXPECT(a0, 7)
  PASS

user_code:
  csrr t0, mstatus
  mv s1, a0
  li a0, 0
  csrr t0, cycle
  mv s2, a0
  li a0, 0
  mret
  mv s3, a0
  li a0, 0
  wfi
  mv s4, a0
  ecall

  .align 2
handler:
  csrr a0, mcause
  csrr a1, mtval
  csrr t2, mepc
  beqz s11, skip
  li t3, 1
  beq a0, t3, resume
  li t3, 8
  beq a0, t3, resume
skip:
  lhu t3, 0(t2)
  andi t3, t3, 3
  li t4, 3
  addi t2, t2, 2
  bne t3, t4, 1f
  addi t2, t2, 2
1:
  csrw mepc, t2
  mret
resume:
  csrw mepc, s11
  li s11, 0
  li t3, 0x1800
  csrs mstatus, t3
  mret

  .data
  .align 3
scratch:
  .dword 0
  .dword 0
