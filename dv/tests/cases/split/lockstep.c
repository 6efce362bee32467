#include "split.h"

static uint64_t table[64];

/* lockstep run after split runs: hart id 0, and both halves of each tcm reachable, the stack
   included, which sits in the half that core 1 owns in split mode */
int main(void) {
  uint64_t sum = 0;
  CHECK(split_hart() == 0, 2);
  for (int i = 0; i < 64; i++) table[i] = (uint64_t)i * 0x9E3779B97F4A7C15ull;

  volatile uint64_t *upper = (volatile uint64_t *)(uintptr_t)(CW_DTCM_BASE + SPLIT_HALF + 0x100);
  for (int i = 0; i < 16; i++) upper[i] = table[i] ^ 0x5555;
  for (int i = 0; i < 16; i++) sum += upper[i];
  sum += MMIO64(CW_ITCM_BASE + SPLIT_HALF + 0x7000);

  sum += split_device_traffic(SPLIT_RAM0, 16, sum);
  split_soft_interrupt();
  CHECK(split_irq_count == 1, 3);
  CHECK(split_fault_count == 0, 4);
  MMIO64(SPLIT_RAM0) = sum;
  return 0;
}
