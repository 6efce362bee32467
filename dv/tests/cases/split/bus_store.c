#include "bus_timer.h"

/* run on both harts: one device store, read back unless it faulted */
int main(void) {
  uint32_t addr = bus_timer_addr();
  uint64_t stored = BUS_TIMER_STORED(addr);
  uint64_t result;

  MMIO64(addr) = stored;
  if (split_fault_count == 0) {
    CHECK(MMIO64(addr) == stored, 0x62);
    result = stored + 1;
  } else {
    CHECK(split_fault_count == 1 && split_fault_cause == 7 && split_fault_tval == addr, 0x63);
    result = BUS_TIMER_FAULTED;
  }
  MMIO64(BUS_TIMER_RESULT(addr)) = result;
  return 0;
}
