#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t trap_cause, trap_value, trap_count;
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  trap_cause = mcause;
  trap_value = mtval;
  trap_count++;
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

// the slow load times out while the rollback runs, and its re-execution takes the recorded error
int main(void) {
  result = rb_work(20);
  (void)MMIO32(TB_SLOW_BASE + 0x20);
  CHECK(trap_count == 1 && trap_cause == 5 && trap_value == TB_SLOW_BASE + 0x20, 1);

  // the late response drains before the end store
  result += rb_work(300);
  return 0;
}
