  .section .text.init, "ax"
  .globl _start
_start:
  .option push
  .option norvc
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
  .option pop

  # spike opens pmp entry 0 at reset, the island leaves every entry off
  csrw pmpcfg0, zero
  csrw pmpaddr0, zero

  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  la t0, cw_trap_vector
  csrw mtvec, t0

  call main
  j cw_exit

  # end of test
  # the device store ends the testbench run, the tohost store ends spike
  .globl cw_exit
  .globl cw_end_store
cw_exit:
  li t0, 0x40000000
cw_end_store:
  sw a0, 0(t0)
  fence
  la t1, tohost
  slli a0, a0, 1
  ori a0, a0, 1
  sd a0, 0(t1)
1:
  j 1b

  # trap vector
  .align 2
  .globl cw_trap_vector
cw_trap_vector:
  addi sp, sp, -256
  sd x1, 8(sp)
  sd x3, 24(sp)
  sd x4, 32(sp)
  sd x5, 40(sp)
  sd x6, 48(sp)
  sd x7, 56(sp)
  sd x8, 64(sp)
  sd x9, 72(sp)
  sd x10, 80(sp)
  sd x11, 88(sp)
  sd x12, 96(sp)
  sd x13, 104(sp)
  sd x14, 112(sp)
  sd x15, 120(sp)
  sd x16, 128(sp)
  sd x17, 136(sp)
  sd x18, 144(sp)
  sd x19, 152(sp)
  sd x20, 160(sp)
  sd x21, 168(sp)
  sd x22, 176(sp)
  sd x23, 184(sp)
  sd x24, 192(sp)
  sd x25, 200(sp)
  sd x26, 208(sp)
  sd x27, 216(sp)
  sd x28, 224(sp)
  sd x29, 232(sp)
  sd x30, 240(sp)
  sd x31, 248(sp)
  addi t0, sp, 256
  sd t0, 16(sp)

  mv a0, sp
  csrr a1, mcause
  csrr a2, mepc
  csrr a3, mtval
  call cw_trap
  csrw mepc, a0

  ld x1, 8(sp)
  ld x3, 24(sp)
  ld x4, 32(sp)
  ld x5, 40(sp)
  ld x6, 48(sp)
  ld x7, 56(sp)
  ld x8, 64(sp)
  ld x9, 72(sp)
  ld x10, 80(sp)
  ld x11, 88(sp)
  ld x12, 96(sp)
  ld x13, 104(sp)
  ld x14, 112(sp)
  ld x15, 120(sp)
  ld x16, 128(sp)
  ld x17, 136(sp)
  ld x18, 144(sp)
  ld x19, 152(sp)
  ld x20, 160(sp)
  ld x21, 168(sp)
  ld x22, 176(sp)
  ld x23, 184(sp)
  ld x24, 192(sp)
  ld x25, 200(sp)
  ld x26, 208(sp)
  ld x27, 216(sp)
  ld x28, 224(sp)
  ld x29, 232(sp)
  ld x30, 240(sp)
  ld x31, 248(sp)
  addi sp, sp, 256
  mret

  # unexpected traps end the test with 0x100 plus the cause
  .weak cw_trap
cw_trap:
  andi a0, a1, 0xff
  ori a0, a0, 0x100
  j cw_exit

  # debug entry counts its visits and returns
  .section .text.debug, "ax"
  .globl cw_debug_entry
cw_debug_entry:
  csrw dscratch0, t0
  la t0, cw_debug_save
  sd t1, 0(t0)
  ld t1, 8(t0)
  addi t1, t1, 1
  sd t1, 8(t0)
  ld t1, 0(t0)
  csrr t0, dscratch0
  dret

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .section .bss
  .align 3
cw_debug_save:
  .dword 0
  .globl cw_debug_count
cw_debug_count:
  .dword 0
