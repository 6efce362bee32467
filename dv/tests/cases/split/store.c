#include "split.h"

/* run on both harts: a doubleword store, an amo and a word store into the other hart's half
   each end in a store access fault */
int main(void) {
  uint32_t other = CW_DTCM_BASE + (uint32_t)split_hart() * SPLIT_HALF ^ SPLIT_HALF;
  uint64_t before = split_fault_count;
  MMIO64(other + 0x80) = 0x1234;
  __atomic_fetch_add((volatile uint64_t *)(uintptr_t)(other + 0x88), 1, __ATOMIC_RELAXED);
  MMIO32(other + 0x90) = 7;
  CHECK(split_fault_count == before + 3, 0x50);
  CHECK(split_fault_cause == 7 && split_fault_tval == other + 0x90, 0x51);
  return 0;
}
