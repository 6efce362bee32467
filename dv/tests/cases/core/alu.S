#include "test.h"

  .text
  .globl test_main
test_main:
  li a0, 0x123456789abcdef0
  li a1, -7
  add a2, a0, a1
  sub a3, a0, a1
  addi a4, a1, -2048
  addiw a5, a0, 2047
  addw a6, a0, a1
  subw a7, a1, a0
  sll s0, a0, a1
  slli s1, a0, 63
  slliw s2, a0, 31
  sllw s3, a0, a1
  srl s4, a0, a1
  srli s5, a1, 1
  srliw s6, a1, 3
  srlw s7, a1, a0
  sra s8, a1, a0
  srai s9, a0, 17
  sraiw s10, a0, 9
  sraw s11, a1, a1
  slt t0, a1, a0
  sltu t1, a1, a0
  slti t2, a1, -8
  sltiu t3, a1, -1
  # equal operands separate less-than from less-or-equal
  sltu t4, a0, a0
  slt t5, a1, a1
  sltiu t6, zero, 0
  sltu t4, zero, a0
  xor t4, a0, a1
  xori t5, a0, -1
  or t0, a0, a1
  ori t1, a1, 0x555
  and t2, a0, a1
  andi t3, a0, 0x0f0
  lui t4, 0xfffff
  lui t5, 0x7ffff
  auipc t0, 0x12345
  # dependent chains exercise the bypass paths
  addi t1, zero, 1
  add t1, t1, t1
  add t1, t1, t1
  add t2, t1, t1
  add t3, t2, t1
  add t4, t3, t2
  add t5, t4, t3
  EXPECT(t5, 32)
  # compressed forms
  c.li a0, 13
  c.addi a0, -3
  c.slli a0, 4
  c.srli a0, 1
  c.srai a0, 1
  c.andi a0, 15
  c.mv a1, a0
  c.add a1, a0
  c.addw a1, a0
  c.subw a1, a0
  c.lui a2, 0x1f
  c.addiw a2, 1
  c.sub a2, a1
  c.xor a2, a1
  c.or a2, a1
  c.and a2, a1
  c.addi16sp sp, -64
  c.addi4spn a3, sp, 16
  c.addi16sp sp, 64
  EXPECT(a1, 16)
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  PASS
