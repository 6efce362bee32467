#include "cw_test.h"

#define ROUNDS 30

volatile uint64_t table[ROUNDS];
volatile uint64_t counter;

// dtcm stores and amos with actuator traffic, for faults in either core
int main(void) {
  uint64_t acc = 3;
  for (int k = 0; k < ROUNDS; k++) {
    acc = acc * 7 + (uint64_t)k;
    table[k] = acc;
    __atomic_fetch_add(&counter, acc & 0xFF, __ATOMIC_RELAXED);
    if (k % 5 == 0) MMIO64(TB_ACTUATOR_BASE + 8 * (k / 5)) = acc;
  }
  uint64_t check = 0;
  for (int k = 0; k < ROUNDS; k++) check ^= table[k];
  for (int k = 0; k < ROUNDS; k += 5) CHECK(MMIO64(TB_ACTUATOR_BASE + 8 * (k / 5)) == table[k], 1);
  CHECK(check != 0 && counter != 0, 2);
  return 0;
}
