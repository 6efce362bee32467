#include "test.h"

  .text
  .globl test_main
test_main:
  li s0, 0
  li s1, 20
loop:
  addi s0, s0, 1
  blt s0, s1, loop
  EXPECT(s0, 20)

  li a0, -1
  li a1, 1
  beq a0, a1, fail_branch
  bne a0, a0, fail_branch
  bge a0, a1, fail_branch
  bltu a0, a1, fail_branch
  blt a1, a0, fail_branch
  bgeu a1, a0, fail_branch
  beq a0, a0, 1f
  j fail_branch
1:
  bgeu a0, a1, 2f
  j fail_branch
2:
  bge a1, a0, 3f
  j fail_branch
3:
  # equal operands
  bltu a1, a1, fail_branch
  blt a0, a0, fail_branch
  bgeu a1, a1, 4f
  j fail_branch
4:
  # calls and returns, taken jumps into misaligned 32-bit instructions
  call func_a
  EXPECT(a2, 7)
  la t0, func_b
  jalr ra, 0(t0)
  EXPECT(a3, 9)
  c.li a4, 0
  c.beqz a4, 4f
  j fail_branch
4:
  c.bnez a4, fail_branch
  c.li a4, 3
  c.bnez a4, 5f
  j fail_branch
5:
  la t1, func_c
  c.jalr t1
  EXPECT(a5, 11)
  la t1, 6f
  c.jr t1
  j fail_branch
6:
  c.j 7f
  j fail_branch
  .align 2
  c.nop
7:
  # back-to-back dependent branches
  li t2, 5
  li t3, 0
8:
  addi t3, t3, 2
  addi t2, t2, -1
  bnez t2, 8b
  EXPECT(t3, 10)
  # jal and jalr link values
  jal t4, 10f
10:
  la t5, 10b
  bne t4, t5, fail_branch
  PASS

fail_branch:
  li gp, 2
  j fail

  .align 2
  c.nop
func_a:
  li a2, 7
  ret
  c.nop
func_b:
  li a3, 9
  c.jr ra
func_c:
  c.li a5, 11
  ret
