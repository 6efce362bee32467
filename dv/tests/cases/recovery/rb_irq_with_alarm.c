#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t ext_count;
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 11)) cw_exit(0x200 | (mcause & 0xFF));
  CSR_CLEAR(mie, 1u << 11);
  ext_count++;
  return mepc;
}

// the external line rises so that its trap entry meets the alarm of the flip
int main(void) {
  CSR_SET(mie, 1u << 11);
  CSR_SET(mstatus, 1u << 3);
  result = rb_work(30);
  RB_MARK(rb_flip_point);
  result += rb_work(200);
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK(ext_count == 1, 1);
  return 0;
}
