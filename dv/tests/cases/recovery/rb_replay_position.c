#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t ext_count;
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 11)) cw_exit(0x200 | (mcause & 0xFF));
  ext_count++;
  return mepc;
}

// short external pulses at every phase of the periodic checkpoints, and flips after some of them
int main(void) {
  CSR_SET(mie, 1u << 11);
  CSR_SET(mstatus, 1u << 3);
  for (int k = 0; k < 40; k++) result += rb_work(60);
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK(ext_count > 0, 1);
  return 0;
}
