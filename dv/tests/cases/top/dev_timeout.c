#include "cw_test.h"

volatile uint64_t trap_cause[4], trap_value[4];
volatile unsigned trap_count;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  trap_cause[trap_count & 3] = mcause;
  trap_value[trap_count & 3] = mtval;
  trap_count++;
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

int main(void) {
  trap_count = 0;

  // the slow device answers long after the bus timeout
  (void)MMIO32(TB_SLOW_BASE + 0x10);
  CHECK(trap_count == 1 && trap_cause[0] == 5 && trap_value[0] == TB_SLOW_BASE + 0x10, 1);

  // while the late response is still open, new AXI accesses fail without leaving, registers still work
  MMIO32(TB_RAM_BASE) = 1;
  CHECK(trap_count == 2 && trap_cause[1] == 7 && trap_value[1] == TB_RAM_BASE, 2);
  CHECK(MMIO32(CW_REGS_BASE) == 0x43570100u, 3);
  CHECK(trap_count == 2, 4);

  // after the late response has been discarded the bus works again
  for (volatile int k = 0; k < 400; k++) {
  }
  MMIO32(TB_RAM_BASE + 4) = 2;
  CHECK(trap_count == 2 && MMIO32(TB_RAM_BASE + 4) == 2, 5);
  return 0;
}
