#include "test.h"

  .text
  .globl test_main
test_main:
  csrw minstret, zero
  csrr a0, minstret
  csrr a1, minstret
  csrr a2, instret
  li t0, -1
  csrw mscratch, t0
  csrr a3, mscratch
  csrrw a4, mscratch, zero
  csrrs a5, mscratch, t0
  csrrc a6, mscratch, t0
  csrrwi a7, mscratch, 21
  csrrsi s0, mscratch, 10
  csrrci s1, mscratch, 1
  csrr s2, mscratch
  csrw mepc, t0
  csrr s3, mepc
  csrw mcause, t0
  csrr s4, mcause
  csrw mtval, t0
  csrr s5, mtval
  csrw mie, t0
  csrr s6, mie
  csrw mie, zero
  csrr s7, misa
  csrr s8, mvendorid
  csrr s10, mimpid
  csrr s11, mhartid
  csrr t2, pmpcfg2
  csrr t3, pmpaddr9
  csrr t4, pmpaddr63
  li t0, 0x80000101
  csrw mtvec, t0
  csrr t5, mtvec
  li t0, 0x80000103
  csrw mtvec, t0
  csrr t5, mtvec
  la t0, unexpected_trap
  csrw mtvec, t0
  # mstatus fields
  li t0, 0x1800
  csrc mstatus, t0
  csrr a0, mstatus
  li t0, 0x800
  csrs mstatus, t0
  csrr a1, mstatus
  li t0, 0x1000
  csrs mstatus, t0
  csrr a2, mstatus
  li t0, 0x200088
  csrs mstatus, t0
  csrr a3, mstatus
  li t0, 0x200088
  csrc mstatus, t0
  csrr a4, mstatus
  # counter enables and inhibits
  csrwi mcounteren, 7
  csrr a5, mcounteren
  csrwi mcounteren, 0
  li t0, 7
  csrw mcountinhibit, t0
  csrr a6, mcountinhibit
  csrw minstret, zero
  nop
  nop
  csrr a7, minstret
  csrw mcountinhibit, zero
  nop
  csrr s0, minstret
  csrr s1, minstret
  sub s2, s1, s0
  EXPECT(s2, 1)
  # input reads, compared by register only
  csrr a0, cycle
  csrr a1, time
  csrr a2, mip
  csrr a3, mcycle
  csrrs a4, mcycle, zero

  # reads without writes and writes without reads
  csrrs zero, mscratch, zero
  csrrw zero, mscratch, t0
  csrr s3, mscratch
  csrrc s4, misa, zero
  csrrs s5, mhartid, zero
  # pmp address and configuration registers
  li t0, -1
  csrw pmpaddr3, t0
  csrr s6, pmpaddr3
  li t0, 0x1f1e1d1c1b1a1918
  csrw pmpcfg0, t0
  csrr s7, pmpcfg0
  csrw pmpcfg0, zero
  csrw pmpaddr3, zero

  # Spike reports its own architecture id, the core reads zero
  .globl spike_end
spike_end:
  csrr s9, marchid
  EXPECT(s9, 0)
  csrr s9, mvendorid
  EXPECT(s9, 0)
  csrr s9, mimpid
  EXPECT(s9, 0)
  csrw misa, zero
  csrr s9, misa
  EXPECT(s9, 0x8000000000101105)
  PASS
