#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t ext_count;
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 11)) cw_exit(0x200 | (mcause & 0xFF));
  MMIO64(TB_EXT_LINE_ADDR) = 0;
  ext_count++;
  return mepc;
}

int main(void) {
  CSR_SET(mie, 1u << 11);
  CSR_SET(mstatus, 1u << 3);
  MMIO64(TB_EXT_LINE_ADDR) = 1;
  while (ext_count == 0) {
  }
  CSR_CLEAR(mstatus, 1u << 3);

  // five periodic checkpoints without a device access, then the flip and a new device load
  result = rb_work(400);
  RB_MARK(rb_flip_point);
  result += rb_work(30);
  uint64_t sample = MMIO64(TB_SENSOR_ADDR);
  CHECK(sample == 0x1000, 1);
  CHECK(ext_count == 1, 2);
  return 0;
}
