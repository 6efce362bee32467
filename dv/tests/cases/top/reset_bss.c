#include "cw_test.h"

#define WORDS 64
#define ROUNDS 40

static volatile uint64_t runs;
static volatile uint64_t work[WORDS];

int main(void) {
  // a reload after a functional reset must find the bss cleared again
  CHECK(runs == 0, 1);
  for (int i = 0; i < WORDS; i++) CHECK(work[i] == 0, 2);
  runs = 1;
  for (int i = 0; i < WORDS; i++) work[i] = 0x5a5a0000u + i;

  uint64_t sum = 0;
  for (int round = 0; round < ROUNDS; round++)
    for (int i = 0; i < WORDS; i++) sum += work[i] ^ round;
  CHECK(sum != 0, 3);
  return 0;
}
