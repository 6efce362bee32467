#include "cw_test.h"

static uint64_t table[64];

int main(void) {
  uint64_t sum = 0;

  for (int i = 0; i < 64; i++) table[i] = (uint64_t)i * i + 3;
  for (int i = 0; i < 64; i++) sum += table[i];
  CHECK(sum == 85536, 1);

  MMIO64(TB_RAM_BASE) = sum;
  CHECK(MMIO64(TB_RAM_BASE) == sum, 2);
  return 0;
}
