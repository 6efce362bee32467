#include "split.h"

static uint64_t table[64];
static volatile uint64_t lock_word;

/* hart 0: contention, device traffic, atomics on its own dtcm and soft interrupts */
int main(void) {
  uint64_t sum = 0;
  split_contend(SPLIT_CONTEND_ROUNDS);
  for (int i = 0; i < 64; i++) table[i] = (uint64_t)i * 0x9E3779B97F4A7C15ull;

  for (int pass = 0; pass < 6; pass++) {
    sum += split_device_traffic(SPLIT_RAM0, 24, sum + (uint64_t)pass);
    split_soft_interrupt();
    for (int i = 0; i < 64; i++) {
      __atomic_fetch_add(&table[i], sum, __ATOMIC_RELAXED);
      sum ^= table[(i * 7) & 63];
    }
    while (__atomic_exchange_n(&lock_word, 1, __ATOMIC_ACQUIRE)) {
    }
    __atomic_store_n(&lock_word, 0, __ATOMIC_RELEASE);
  }
  CHECK(split_irq_count == 6, 2);

  split_other_half(CW_ITCM_BASE, CW_DTCM_BASE);
  MMIO64(SPLIT_RAM0) = sum;
  return 0;
}
