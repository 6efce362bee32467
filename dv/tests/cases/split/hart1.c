#include "split.h"

static uint32_t primes[200];

/* hart 1: contention, multiply and divide, compressed code, device traffic and soft interrupts */
int main(void) {
  uint64_t sum = 0;
  int count = 0;
  split_contend(SPLIT_CONTEND_ROUNDS);
  for (uint32_t n = 2; count < 200; n++) {
    int prime = 1;
    for (int i = 0; i < count && primes[i] * primes[i] <= n; i++) {
      if (n % primes[i] == 0) {
        prime = 0;
        break;
      }
    }
    if (prime) primes[count++] = n;
    if ((n & 63) == 0) sum += split_device_traffic(SPLIT_RAM1, 4, sum ^ n);
    if ((n & 255) == 0) split_soft_interrupt();
  }
  for (int i = 0; i < 200; i++) sum = sum * 31 + (uint64_t)primes[i] / 3 + (uint64_t)primes[i] % 7;
  CHECK(primes[199] == 1223, 2);
  CHECK(split_irq_count >= 4, 3);

  split_other_half(CW_ITCM_BASE + SPLIT_HALF, CW_DTCM_BASE + SPLIT_HALF);
  MMIO64(SPLIT_RAM1) = sum;
  return 0;
}
