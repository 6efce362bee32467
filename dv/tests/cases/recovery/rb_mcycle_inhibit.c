#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t reads[8];
volatile uint64_t result;

int main(void) {
  CSR_SET(mcountinhibit, 1);
  for (int k = 0; k < 4; k++) {
    reads[k] = CSR_READ(mcycle);
    result += rb_work(10);
  }
  RB_MARK(rb_flip_point);
  result += rb_work(20);
  for (int k = 4; k < 8; k++) {
    reads[k] = CSR_READ(mcycle);
    result += rb_work(10);
  }
  for (int k = 1; k < 8; k++) CHECK(reads[k] == reads[0], 1 + k);
  CSR_CLEAR(mcountinhibit, 1);
  return 0;
}
