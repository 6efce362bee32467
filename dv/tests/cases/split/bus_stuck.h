#ifndef BUS_STUCK_H
#define BUS_STUCK_H

#include "bus_timer.h"
#include "cw_dcls_regs.h"

/* SCRUB_INTERVAL value that the testbench writes once core 0's held transfer has been accepted and
   its late response has come back */
#define BUS_STUCK_RELEASE 0x5A5u
#define BUS_STUCK_NEXT(addr) ((addr) + 0x10u)
#define BUS_STUCK_NEXT_RESULT(addr) ((addr) + 0x18u)

static inline uint64_t bus_stuck_access(int store, uint32_t addr) {
  if (store) {
    MMIO64(addr) = BUS_TIMER_STORED(addr);
    return BUS_TIMER_STORED(addr);
  }
  return MMIO64(addr);
}

static inline uint64_t bus_stuck_expected(int store, uint32_t addr) {
  return store ? BUS_TIMER_STORED(addr) : BUS_TIMER_PATTERN(addr);
}

static inline uint32_t bus_stuck_register(uint32_t offset) { return MMIO32(CW_REGS_BASE + offset); }

/* Core 0's first access holds its channel past its bus timeout. Core 1 presents its first access
   either together with core 0's, so that it waits for the channel, or once FAULT_STATUS shows the
   timeout. Its access to the held channel is refused unless the testbench frees the channel in
   time (issued). After the release core 1 makes one more access of core 0's type. */
static inline int bus_stuck(int held_store, int other_store, int after_timeout, int issued) {
  uint64_t hart = split_hart();
  uint32_t addr = bus_timer_addr();
  int store = held_store;
  int refused;
  uint64_t value, first_result, next_result;

  if (after_timeout && hart == 1) {
    while (!(bus_stuck_register(CW_REG_FAULT_STATUS) & CW_FAULT_BUS_TIMEOUT_MASK)) {
    }
    store = other_store;
  }
  value = bus_stuck_access(store, addr);

  refused = hart == 0 || (store == held_store && !issued);
  if (refused) {
    CHECK(split_fault_count == 1 && split_fault_cause == (store ? 7u : 5u) && split_fault_tval == addr, 0x70);
    first_result = BUS_TIMER_FAULTED;
  } else {
    CHECK(split_fault_count == 0, 0x71);
    CHECK(value == bus_stuck_expected(store, addr), 0x72);
    first_result = value + 1;
  }

  while (bus_stuck_register(CW_REG_SCRUB_INTERVAL) != BUS_STUCK_RELEASE) {
  }

  if (hart == 1) {
    uint64_t faults = split_fault_count;
    value = bus_stuck_access(held_store, BUS_STUCK_NEXT(addr));
    CHECK(split_fault_count == faults, 0x73);
    CHECK(value == bus_stuck_expected(held_store, BUS_STUCK_NEXT(addr)), 0x74);
    next_result = value + 1;
    MMIO64(BUS_STUCK_NEXT_RESULT(addr)) = next_result;
  }
  MMIO64(BUS_TIMER_RESULT(addr)) = first_result;
  return 0;
}

#endif
