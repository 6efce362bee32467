#include "test.h"

  .data
  .align 3
buffer:
  .dword 0x0123456789abcdef
  .dword 0xfedcba9876543210
  .dword 0
  .dword 0
  .section .rodata
  .align 3
constant:
  .dword 0x8877665544332211

  .text
  .globl test_main
test_main:
  la s0, buffer
  ld a0, 0(s0)
  lw a1, 0(s0)
  lwu a2, 4(s0)
  lh a3, 6(s0)
  lhu a4, 2(s0)
  lb a5, 7(s0)
  lbu a6, 7(s0)
  ld a7, 8(s0)
  lw t0, 12(s0)
  lb t1, 8(s0)
  # load-use with every distance
  ld t2, 0(s0)
  addi t2, t2, 1
  ld t3, 8(s0)
  nop
  add t3, t3, t2
  ld t4, 0(s0)
  nop
  nop
  xor t4, t4, t3
  # stores of every size and reads back
  li t5, 0x1122334455667788
  sd t5, 16(s0)
  sw t5, 24(s0)
  sh t5, 28(s0)
  sb t5, 30(s0)
  sb t5, 31(s0)
  ld s1, 16(s0)
  ld s2, 24(s0)
  EXPECT(s1, 0x1122334455667788)
  EXPECT(s2, 0x8888778855667788)
  # store followed by a dependent load of the same word
  addi s3, s1, 5
  sd s3, 16(s0)
  ld s4, 16(s0)
  sub s4, s4, s1
  EXPECT(s4, 5)
  # loads from the itcm
  la s5, constant
  ld s6, 0(s5)
  lw s7, 4(s5)
  EXPECT(s7, 0xffffffff88776655)
  # compressed loads and stores
  c.mv a0, s0
  c.ld a1, 8(a0)
  c.lw a2, 12(a0)
  c.sd a1, 16(a0)
  c.sw a2, 24(a0)
  addi sp, sp, -16
  c.sdsp a1, 0(sp)
  c.lwsp a4, 4(sp)
  c.swsp a4, 8(sp)
  c.ldsp a5, 8(sp)
  addi sp, sp, 16
  # device space through the device port
  li s8, DEV_BASE
  li s9, 0x0badf00ddeadbeef
  sd s9, 0(s8)
  sw s9, 8(s8)
  sh s9, 12(s8)
  sb s9, 14(s8)
  ld s10, 0(s8)
  lw s11, 8(s8)
  lhu t0, 12(s8)
  lb t1, 14(s8)
  ld t2, 8(s8)
  add t3, s10, t2
  EXPECT(s10, 0x0badf00ddeadbeef)
  # back-to-back loads and stores to different words
  sd s10, 0(s0)
  sd t3, 8(s0)
  ld a0, 0(s0)
  ld a1, 8(s0)
  ld a2, 0(s8)
  sd a2, 24(s0)
  ld a3, 24(s0)
  EXPECT(a3, 0x0badf00ddeadbeef)
  # a short copy loop
  li t0, 0
  la t1, buffer
  li t2, DEV_BASE + 0x100
copy:
  ld t3, 0(t1)
  sd t3, 0(t2)
  addi t1, t1, 8
  addi t2, t2, 8
  addi t0, t0, 1
  li t4, 4
  blt t0, t4, copy
  li t2, DEV_BASE + 0x100
  ld t5, 24(t2)
  EXPECT(t5, 0x0badf00ddeadbeef)
  PASS
