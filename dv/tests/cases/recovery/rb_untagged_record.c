#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t result;

int main(void) {
  MMIO64(TB_ACTUATOR_BASE + 8) = 0x77;
  result = rb_work(400);
  RB_MARK(rb_flip_point);
  result += rb_work(40);
  uint64_t value = MMIO64(TB_ACTUATOR_BASE + 8);
  CHECK(value == 0x77, 1);
  return 0;
}
