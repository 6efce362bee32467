#include "cw_test.h"
#include "rb_work.h"

#define READS 24

volatile uint64_t stamps[READS];
volatile uint64_t result;

// cycle reads before, across and after a rollback never go backwards
int main(void) {
  for (int k = 0; k < READS; k++) {
    stamps[k] = (k & 1) ? CSR_READ(cycle) : CSR_READ(mcycle);
    result += rb_work(8);
    if (k == READS / 2) RB_MARK(rb_flip_point);
  }
  for (int k = 1; k < READS; k++) CHECK(stamps[k] > stamps[k - 1], 1 + k);
  return 0;
}
