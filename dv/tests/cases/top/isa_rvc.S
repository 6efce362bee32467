  .option rvc
  .text
  .globl main
main:
  c.addi16sp sp, -64
  c.sdsp ra, 56(sp)
  c.sdsp s0, 48(sp)
  c.sdsp s1, 40(sp)

  # arithmetic forms
  c.li a0, -32
  c.li a1, 31
  c.lui a2, 0x1f
  c.lui a3, 0xfffe0
  c.addi a0, 5
  c.addiw a1, -1
  c.addi4spn s0, sp, 16
  c.mv a4, a0
  c.add a4, a1
  c.sub a4, a2
  c.xor a4, a3
  c.or a4, a0
  c.and a4, a1
  c.addw a4, a3
  c.subw a4, a2
  c.slli a4, 63
  c.srli a4, 1
  c.srai a4, 13
  c.andi a4, -7
  c.slli a0, 1
  c.nop

  # stack and register-based loads and stores
  c.sdsp a4, 0(sp)
  c.swsp a3, 8(sp)
  c.ldsp a5, 0(sp)
  c.lwsp s1, 8(sp)
  c.sd a5, 8(s0)
  c.sw s1, 4(s0)
  c.ld a2, 8(s0)
  c.lw a3, 4(s0)
  c.sub a2, a5
  c.bnez a2, fail

  # branches and jumps
  c.li a5, 0
  c.beqz a5, 1f
  c.j fail
1:
  c.bnez a5, fail
  la a2, 2f
  c.jr a2
  c.j fail
2:
  la a2, 3f
  c.jalr a2
3:
  c.mv a5, ra
  la a2, 3b
  c.sub a5, a2
  c.bnez a5, fail

  # 32-bit instructions at halfword alignment across fetch words
  c.nop
  addi a0, a0, 1
  c.nop
  addi a0, a0, 2
  c.nop
  c.nop
  addi a0, a0, 3
  lui a1, 0x12345
  c.nop
  addiw a1, a1, 0x678
  c.nop
  li a2, 0x12345678
  c.sub a1, a2
  c.bnez a1, fail

  c.li a0, 0
  c.ldsp ra, 56(sp)
  c.ldsp s0, 48(sp)
  c.ldsp s1, 40(sp)
  c.addi16sp sp, 64
  c.jr ra

fail:
  li a0, 1
  j cw_exit
