#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t timer_count;
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 7)) cw_exit(0x200 | (mcause & 0xFF));
  MMIO64(TB_MTIMECMP_ADDR) = ~0ull;
  timer_count++;
  return mepc;
}

int main(void) {
  MMIO64(TB_SLOW_BASE + 0x40) = 0x5EED;
  result = rb_work(120);

  // the timer fires while the slow load waits at the gate
  CSR_SET(mie, 1u << 7);
  CSR_SET(mstatus, 1u << 3);
  uint64_t now = CSR_READ(time);
  MMIO64(TB_MTIMECMP_ADDR) = now + 120;
  uint64_t value = MMIO64(TB_SLOW_BASE + 0x40);
  CHECK(value == 0x5EED, 1);
  result += rb_work(40);
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK(timer_count == 1, 2);
  return 0;
}
