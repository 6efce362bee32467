#include "cw_test.h"

#define DCSR_EBREAKM (1u << 15)

volatile uint64_t entries, last_cause, last_dpc, last_prv, arm_ebreak;
extern char ebreak_point[];

// a debug handler of the program's own, placed through DEBUG_ADDR
__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl debug_handler\n"
    "debug_handler:\n"
    "  csrw dscratch0, t0\n"
    "  la t0, debug_save\n"
    "  sd t1, 0(t0)\n"
    "  sd t2, 8(t0)\n"
    "  csrr t1, dcsr\n"
    "  srli t2, t1, 6\n"
    "  andi t2, t2, 7\n"
    "  la t0, last_cause\n"
    "  sd t2, 0(t0)\n"
    "  andi t2, t1, 3\n"
    "  la t0, last_prv\n"
    "  sd t2, 0(t0)\n"
    "  csrr t2, dpc\n"
    "  la t0, last_dpc\n"
    "  sd t2, 0(t0)\n"
    "  la t0, entries\n"
    "  ld t2, 0(t0)\n"
    "  addi t2, t2, 1\n"
    "  sd t2, 0(t0)\n"
    // a request is cleared at its source, an ebreak entry steps over the ebreak and disarms it
    "  srli t2, t1, 6\n"
    "  andi t2, t2, 7\n"
    "  li t0, 3\n"
    "  bne t2, t0, 1f\n"
    "  li t0, 0x40000028\n"
    "  sd zero, 0(t0)\n"
    "  la t0, arm_ebreak\n"
    "  ld t2, 0(t0)\n"
    "  beqz t2, 2f\n"
    "  li t2, 0x8000\n"
    "  csrs dcsr, t2\n"
    "  j 2f\n"
    "1:\n"
    "  csrr t2, dpc\n"
    "  addi t2, t2, 4\n"
    "  csrw dpc, t2\n"
    "  li t2, 0x8000\n"
    "  csrc dcsr, t2\n"
    "2:\n"
    "  la t0, debug_save\n"
    "  ld t1, 0(t0)\n"
    "  ld t2, 8(t0)\n"
    "  csrr t0, dscratch0\n"
    "  dret\n");

uint64_t debug_save[2];
volatile uint64_t trap_cause;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  trap_cause = mcause;
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

int main(void) {
  // a debug request raised by the program, taken after the store that raised it
  MMIO64(TB_DEBUG_LINE_ADDR) = 1;
  __asm__ volatile("nop\n\tnop");
  CHECK(entries == 1 && last_cause == 3 && last_prv == 3, 1);

  // ebreak without ebreakm is a breakpoint exception
  trap_cause = 0;
  __asm__ volatile(".option push\n\t.option norvc\n\tebreak\n\t.option pop");
  CHECK(trap_cause == 3 && entries == 1, 2);

  // dret outside debug mode and debug CSRs are illegal
  __asm__ volatile("dret");
  CHECK(trap_cause == 2, 3);

  // ebreak with dcsr.ebreakm enters debug mode with cause 1 and dpc at the ebreak
  arm_ebreak = 1;
  MMIO64(TB_DEBUG_LINE_ADDR) = 1;
  __asm__ volatile("nop\n\tnop");
  CHECK(entries == 2, 6);
  arm_ebreak = 0;
  __asm__ volatile(".option push\n\t.option norvc\n\t.globl ebreak_point\nebreak_point:\n\tebreak\n\t.option pop");
  CHECK(entries == 3 && last_cause == 1 && last_dpc == (uint64_t)(uintptr_t)ebreak_point, 7);

  // a request while masked interrupts are pending still enters debug mode
  CSR_WRITE(mie, 1u << 11);
  MMIO64(TB_EXT_LINE_ADDR) = 1;
  MMIO64(TB_DEBUG_LINE_ADDR) = 1;
  __asm__ volatile("nop\n\tnop");
  CHECK(entries == 4, 4);
  MMIO64(TB_EXT_LINE_ADDR) = 0;
  CSR_WRITE(mie, 0);
  return 0;
}
