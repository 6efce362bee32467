#include "bus_timer.h"

/* run on both harts: one device load, whose data or access fault is left in the result word */
int main(void) {
  uint32_t addr = bus_timer_addr();
  uint64_t value = MMIO64(addr);
  uint64_t result;

  if (split_fault_count == 0) {
    CHECK(value == BUS_TIMER_PATTERN(addr), 0x60);
    result = value + 1;
  } else {
    CHECK(split_fault_count == 1 && split_fault_cause == 5 && split_fault_tval == addr, 0x61);
    result = BUS_TIMER_FAULTED;
  }
  MMIO64(BUS_TIMER_RESULT(addr)) = result;
  return 0;
}
