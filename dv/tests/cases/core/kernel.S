#include "test.h"

#define COUNT 24

  .data
  .align 3
values:
  .dword 19, 3, 88, 41, 7, 64, 23, 5, 91, 12, 56, 33
  .dword 2, 77, 45, 18, 60, 9, 36, 71, 14, 50, 29, 83
copy:
  .space COUNT * 8

  .text
  .globl test_main
test_main:
  # copy the table
  la a0, values
  la a1, copy
  li a2, COUNT
1:
  ld t0, 0(a0)
  sd t0, 0(a1)
  addi a0, a0, 8
  addi a1, a1, 8
  addi a2, a2, -1
  bnez a2, 1b

  # insertion sort of the copy
  la a0, copy
  li a1, 1
outer:
  slli t0, a1, 3
  add t0, t0, a0
  ld t1, 0(t0)
  mv t2, a1
inner:
  beqz t2, place
  ld t3, -8(t0)
  ble t3, t1, place
  sd t3, 0(t0)
  addi t0, t0, -8
  addi t2, t2, -1
  j inner
place:
  sd t1, 0(t0)
  addi a1, a1, 1
  li t4, COUNT
  blt a1, t4, outer

  # weighted checksum of the sorted table
  li a2, 0
  li a3, 0
  la a0, copy
3:
  ld t0, 0(a0)
  addi a3, a3, 1
  mul t1, t0, a3
  add a2, a2, t1
  addi a0, a0, 8
  li t4, COUNT
  blt a3, t4, 3b
  li t5, 16362
  beq a2, t5, 4f
  li gp, 1
  j fail
4:
  PASS
