#include "cw_test.h"
#include "rb_work.h"

#define READS 56

volatile uint64_t soft_count;
volatile uint64_t stamps[READS];
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 3)) cw_exit(0x200 | (mcause & 0xFF));
  soft_count++;
  return mepc;
}

// input reads and interrupts fill the replay log close to its high-water mark before the flip
int main(void) {
  CSR_SET(mie, 1u << 3);
  CSR_SET(mstatus, 1u << 3);
  for (int k = 0; k < READS; k++) stamps[k] = CSR_READ(time);
  RB_MARK(rb_flip_point);
  result = rb_work(20);
  CSR_CLEAR(mstatus, 1u << 3);
  for (int k = 1; k < READS; k++) CHECK(stamps[k] > stamps[k - 1], 1);
  CHECK(soft_count > 0, 2);
  return 0;
}
