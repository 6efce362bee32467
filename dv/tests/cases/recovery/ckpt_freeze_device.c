#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t result;

// slow device loads at changing distances, so interval requests arrive while a load waits
int main(void) {
  for (int k = 0; k < 12; k++) {
    result += rb_work(40 + 9 * k);
    result += MMIO64(TB_SLOW_BASE);
  }
  CHECK(result != 0, 1);
  return 0;
}
