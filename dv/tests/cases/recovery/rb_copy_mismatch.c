#include "cw_test.h"
#include "rb_work.h"

volatile uint64_t result;

// a periodic checkpoint, then a device store whose forced checkpoint is hit by a mismatch during its copy
int main(void) {
  result = rb_work(100);
  MMIO64(TB_ACTUATOR_BASE + 0x10) = 0x4321;
  result += rb_work(30);
  CHECK(MMIO64(TB_ACTUATOR_BASE + 0x10) == 0x4321, 1);
  return 0;
}
