  # device store, then a run after which the testbench's interval places a boundary before the wfi
  .text
  .globl wfi_after_run
wfi_after_run:
  li t0, 0x800
  csrs mie, t0
  csrsi mstatus, 8
  li t1, 0x50001000
  sd zero, 0(t1)
  .rept 255
  addi t2, t2, 1
  .endr
  .globl wfi_waiting
wfi_waiting:
  wfi
  csrci mstatus, 8
  ret

  # word loads from a0 after straight runs of changing length, the address moving by a1, so a
  # periodic boundary falls right before one of them
  .globl loads_after_runs
loads_after_runs:
  lw t0, 0(a0)
  .irp length, 250, 251, 252, 253, 254, 255, 256, 257, 258, 259, 260, 261, 262
  add a0, a0, a1
  .rept \length
  addi t2, t2, 1
  .endr
  lw t0, 0(a0)
  .endr
  ret

  # a slow load that times out and faults, then register reads after runs while its
  # transaction stays open
  .globl open_load_runs
open_load_runs:
  addi sp, sp, -16
  sd ra, 8(sp)
  li t1, 0x50002000
  ld t0, 0(t1)
  li a0, 0x80020000
  li a1, 0
  call loads_after_runs
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # back-to-back time reads with no device access, a0 of them, returning 1 when they never went
  # backwards
  .globl input_reads
input_reads:
  li a1, 0
  li a2, 1
1:
  beqz a0, 3f
  csrr t0, time
  bgeu t0, a1, 2f
  li a2, 0
2:
  mv a1, t0
  addi a0, a0, -1
  j 1b
3:
  mv a0, a2
  ret
