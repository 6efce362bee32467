#include "test.h"

  .section .text.start, "ax"
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la sp, _stack_top
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, 0
  la t0, unexpected_trap
  csrw mtvec, t0
  j test_main

  .align 2
  .globl unexpected_trap
unexpected_trap:
  li gp, 0xfff
  j fail

  .globl pass
pass:
  li gp, 1
  la t0, tohost
  sd gp, 0(t0)
1:
  j 1b

  .globl fail
fail:
  slli gp, gp, 1
  ori gp, gp, 1
  la t0, tohost
  sd gp, 0(t0)
1:
  j 1b

  .section .tohost, "aw", @progbits
  .align 3
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
