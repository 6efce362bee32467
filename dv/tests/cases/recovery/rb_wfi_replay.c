#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t ext_count;
volatile uint64_t soft_count;
volatile uint64_t result;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause == (MCAUSE_INTERRUPT | 11)) {
    CSR_CLEAR(mie, 1u << 11);
    ext_count++;
  } else if (mcause == (MCAUSE_INTERRUPT | 3)) {
    CSR_CLEAR(mie, 1u << 3);
    soft_count++;
  } else {
    cw_exit(0x200 | (mcause & 0xFF));
  }
  return mepc;
}

// Two wfi right after a forced checkpoint, each woken by an external pulse, the first with
// mstatus.MIE clear and the second taking the interrupt. The flip comes later in the same interval,
// so both are executed again during replay with the line low. A software interrupt ends the program.
int main(void) {
  CSR_SET(mie, (1u << 11) | (1u << 3));
  MMIO32(TB_ACTUATOR_BASE) = 0x57F1;
  RB_MARK(rb_wfi_quiet);
  __asm__ volatile("wfi" ::: "memory");
  result = rb_work(40);
  CSR_SET(mstatus, 1u << 3);
  RB_MARK(rb_wfi_trap);
  __asm__ volatile("wfi" ::: "memory");
  result += rb_work(60);
  RB_MARK(rb_flip_point);
  result += rb_work(100);
  RB_MARK(rb_soft_wait);
  while (soft_count == 0) __asm__ volatile("wfi" ::: "memory");
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK(ext_count == 1, 1);
  CHECK(soft_count == 1, 2);
  return 0;
}
