#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t result;

// a committed store to the slow device still waits for its response when the alarm comes
int main(void) {
  result = rb_work(20);
  MMIO64(TB_SLOW_BASE + 0x80) = 0xABCD;
  result += rb_work(20);
  CHECK(MMIO64(TB_SLOW_BASE + 0x80) == 0xABCD, 1);
  return 0;
}
