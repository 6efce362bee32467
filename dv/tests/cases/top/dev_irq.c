#include "cw_test.h"

#define LOADS 24

volatile uint64_t external_count;
extern volatile uint64_t cw_debug_count;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 11)) cw_exit(0x200 | (mcause & 0xFF));
  external_count++;
  return mepc;
}

int main(void) {
  CSR_SET(mie, 1u << 11);
  CSR_SET(mstatus, 1u << 3);
  for (unsigned k = 0; k < LOADS; k++) {
    uint64_t sample = MMIO64(TB_SENSOR_ADDR);
    CHECK(sample == 0x1000 + 3 * k, 1);
    MMIO64(TB_RAM_BASE + 8 * k) = sample;
  }
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK(external_count > 0, 2);
  CHECK(cw_debug_count > 0, 3);
  return 0;
}
