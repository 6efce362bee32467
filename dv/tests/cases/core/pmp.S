#include "test.h"

#define CFG_R 0x01
#define CFG_W 0x02
#define CFG_X 0x04
#define CFG_TOR 0x08
#define CFG_NA4 0x10
#define CFG_NAPOT 0x18
#define CFG_L 0x80

  .text
  .globl test_main
test_main:
  la t0, handler
  csrw mtvec, t0
  li s11, 0

  # entry 0: half of the device window, read and write
  li t0, (DEV_BASE | 0x3fff) >> 2
  csrw pmpaddr0, t0
  # entries 1 and 2: itcm up to the fence label, read and execute
  li t0, 0x80000000 >> 2
  csrw pmpaddr1, t0
  la t0, user_fence
  srli t0, t0, 2
  csrw pmpaddr2, t0
  # entry 3: first 4 KiB of the dtcm, read and write
  li t0, (0x80010000 | 0x7ff) >> 2
  csrw pmpaddr3, t0
  # entry 4: one read-only word
  li t0, 0x80011000 >> 2
  csrw pmpaddr4, t0
  li t0, ((CFG_NA4 | CFG_R) << 32) | ((CFG_NAPOT | CFG_R | CFG_W) << 24) | ((CFG_TOR | CFG_R | CFG_X) << 16) | (CFG_NAPOT | CFG_R | CFG_W)
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0

  # machine mode is not restricted by unlocked entries
  li t1, 0x80012000
  ld t2, 0(t1)
  li t1, 0x80011000
  sw t2, 0(t1)

  # machine mode with mprv uses the user rules
  li t0, 0x20000
  csrs mstatus, t0
  li t1, 0x80012000
  ld t2, 0(t1)
  EXPECT(a0, 5)
  li t1, 0x80010010
  ld t2, 0(t1)
  li t0, 0x20000
  csrc mstatus, t0

  # user mode
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  la s11, back_in_m
  mret
back_in_m:
  EXPECT(a0, 8)
  EXPECT(s1, 0)
  EXPECT(s2, 7)
  EXPECT(s3, 5)
  EXPECT(s4, 5)
  EXPECT(s5, 0)
  EXPECT(s6, 5)
  EXPECT(s7, 7)
  EXPECT(s8, 1)
  EXPECT(s9, 1)

  # a locked entry binds machine mode too
  li t0, 0x80013000 >> 2
  csrw pmpaddr5, t0
  li t0, (CFG_NA4 | CFG_L) << 40
  csrs pmpcfg0, t0
  li t1, 0x80013000
  li a0, 0
  lw t2, 0(t1)
  EXPECT(a0, 5)
  li a0, 0
  lw t2, 4(t1)
  EXPECT(a0, 0)
  # locked entries ignore writes
  li t0, 0xff << 40
  csrc pmpcfg0, t0
  csrr t3, pmpcfg0
  li t0, 0
  csrw pmpaddr5, t0
  csrr t4, pmpaddr5
  PASS

user_code:
  li a0, 0
  li t1, 0x80010008
  ld t2, 0(t1)
  sd t2, 8(t1)
  mv s1, a0
  li t1, 0x80011000
  lw t2, 0(t1)
  sw t2, 0(t1)
  mv s2, a0
  li a0, 0
  li t1, 0x80012000
  ld t2, 0(t1)
  mv s3, a0
  li a0, 0
  li t1, 0x80011000
  ld t2, 0(t1)
  mv s4, a0
  li a0, 0
  li t1, DEV_BASE
  sd t2, 16(t1)
  ld t3, 16(t1)
  mv s5, a0
  li t1, DEV_BASE + 0x8000
  ld t3, 0(t1)
  mv s6, a0
  li a0, 0
  li t1, DEV_BASE + 0x8000
  sd t3, 0(t1)
  mv s7, a0
  li a0, 0
  la s11, 1f
  call forbidden
1:
  mv s8, a0
  # a wide instruction whose upper half lies past the fence faults on that half
  li a0, 0
  la s11, 2f
  j straddle
2:
  mv s9, a0
  la s11, back_in_m
  ecall

  .balign 16
straddle:
  c.nop
  .half 0x0013
user_fence:
  .half 0x0000
  .balign 16
forbidden:
  li a0, 99
  ret

  .align 2
handler:
  csrr a0, mcause
  csrr a1, mtval
  csrr t5, mepc
  li t6, 8
  beq a0, t6, resume
  li t6, 1
  beq a0, t6, fetch_fault
  lhu t6, 0(t5)
  andi t6, t6, 3
  addi t5, t5, 2
  li gp, 3
  bne t6, gp, 1f
  addi t5, t5, 2
1:
  csrw mepc, t5
  mret
fetch_fault:
  csrw mepc, s11
  mret
resume:
  csrw mepc, s11
  li t6, 0x1800
  csrs mstatus, t6
  mret
