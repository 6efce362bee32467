#include "cw_test.h"

volatile uint64_t trap_cause, trap_count;
uint64_t samples[16];

// ecall with a7 = 1 from user mode asks to continue in machine mode
uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)mtval;
  trap_cause = mcause;
  trap_count++;
  if (mcause == 8 && frame->x[17] == 1) CSR_SET(mstatus, 3ull << 11);
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

int main(void) {
  unsigned n = 0;

  // cycle and time move forward, instret counts retired instructions
  uint64_t first = CSR_READ(mcycle);
  uint64_t again = CSR_READ(cycle);
  CHECK(again > first, 1);
  uint64_t time0 = CSR_READ(time);
  for (volatile int k = 0; k < 20; k++) {
  }
  CHECK(CSR_READ(time) > time0, 2);
  uint64_t retired = CSR_READ(minstret);
  __asm__ volatile("nop\n\tnop\n\tnop");
  samples[n++] = CSR_READ(instret) - retired;

  // inhibit stops the counters
  CSR_WRITE(mcountinhibit, 5);
  uint64_t frozen = CSR_READ(minstret);
  __asm__ volatile("nop\n\tnop");
  samples[n++] = CSR_READ(minstret) - frozen;
  uint64_t stopped = CSR_READ(mcycle);
  CHECK(CSR_READ(mcycle) == stopped, 3);
  CSR_WRITE(mcountinhibit, 0);

  // user mode reads need mcounteren
  CSR_WRITE(pmpaddr0, ~0ull >> 10);
  CSR_WRITE(pmpcfg0, 0x1F);
  CSR_WRITE(mcounteren, 0);
  trap_count = 0;
  CSR_CLEAR(mstatus, 3ull << 11);
  __asm__ volatile("la t0, 1f\n\tcsrw mepc, t0\n\tmret\n1:" ::: "t0", "memory");
  __asm__ volatile("csrr t0, cycle" ::: "t0");
  __asm__ volatile("csrr t0, instret" ::: "t0");
  __asm__ volatile("li a7, 1\n\tecall" ::: "a7", "memory");
  CHECK(trap_count == 3 && trap_cause == 8, 4);
  CSR_WRITE(mcounteren, 7);
  CSR_CLEAR(mstatus, 3ull << 11);
  __asm__ volatile("la t0, 1f\n\tcsrw mepc, t0\n\tmret\n1:" ::: "t0", "memory");
  __asm__ volatile("csrr t0, cycle\n\tcsrr t0, time\n\tcsrr t0, instret" ::: "t0");
  __asm__ volatile("li a7, 1\n\tecall" ::: "a7", "memory");
  CHECK(trap_count == 4, 5);
  CSR_WRITE(pmpcfg0, 0);
  CSR_WRITE(pmpaddr0, 0);
  return 0;
}
