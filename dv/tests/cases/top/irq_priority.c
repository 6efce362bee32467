#include "cw_test.h"

#define MIP_MSIP (1u << 3)
#define MIP_MTIP (1u << 7)
#define MIP_MEIP (1u << 11)

volatile uint64_t order[8];
volatile unsigned taken;

// each handler clears its own source, so the order of entries shows the priority
uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (!(mcause & MCAUSE_INTERRUPT)) cw_exit(0x200 | (mcause & 0xFF));
  order[taken++ & 7] = mcause & 0xFF;
  switch (mcause & 0xFF) {
    case 11: MMIO64(TB_EXT_LINE_ADDR) = 0; break;
    case 3: MMIO64(TB_SOFT_LINE_ADDR) = 0; break;
    case 7: MMIO64(TB_MTIMECMP_ADDR) = ~0ull; break;
    default: cw_exit(0x300 | (mcause & 0xFF));
  }
  return mepc;
}

int main(void) {
  // all three pending while interrupts are masked
  MMIO64(TB_MTIMECMP_ADDR) = 0;
  MMIO64(TB_SOFT_LINE_ADDR) = 1;
  MMIO64(TB_EXT_LINE_ADDR) = 1;
  CSR_WRITE(mie, MIP_MSIP | MIP_MTIP | MIP_MEIP);
  uint64_t pending = 0;
  for (int spin = 0; spin < 100 && (pending & (MIP_MSIP | MIP_MTIP | MIP_MEIP)) != (MIP_MSIP | MIP_MTIP | MIP_MEIP);
       spin++)
    pending = CSR_READ(mip);
  CHECK(taken == 0, 1);

  // unmasking takes external, then software, then timer
  CSR_SET(mstatus, 1u << 3);
  for (int spin = 0; spin < 100 && taken < 3; spin++) __asm__ volatile("nop");
  CHECK(taken == 3, 2);
  CHECK(order[0] == 11 && order[1] == 3 && order[2] == 7, 3);

  // a disabled source is not taken, and wfi wakes on an enabled one whatever mstatus.MIE
  CSR_CLEAR(mstatus, 1u << 3);
  CSR_WRITE(mie, MIP_MSIP);
  MMIO64(TB_EXT_LINE_ADDR) = 1;
  MMIO64(TB_SOFT_LINE_ADDR) = 1;
  __asm__ volatile("wfi");
  CHECK(taken == 3, 4);
  CSR_WRITE(mie, MIP_MSIP | MIP_MEIP);
  CSR_SET(mstatus, 1u << 3);
  __asm__ volatile("nop");
  CHECK(taken == 5 && order[3] == 11 && order[4] == 3, 5);

  // mret restores the enable from MPIE
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK((CSR_READ(mstatus) & (1u << 7)) != 0, 6);
  return 0;
}
