#include <stdint.h>

#include "cw_dcls_regs.h"

/* a build without every option passes its own BUILD value */
#ifndef CW_EXPECT_BUILD
#define CW_EXPECT_BUILD CW_BUILD_RESET
#endif

#define ALL_BITS 0xFFFFFFFFu

struct expectation {
  uint32_t offset;
  uint32_t value;
  uint32_t mask;
};

/*
 * A plain boot loads the TCMs and sets CTRL.RUN and nothing else, so bits that
 * boot changes are expected at their post-boot value. Bits that depend on
 * timing or on the number of device accesses so far are masked.
 */
static const struct expectation expected[] = {
    {CW_REG_ID, CW_ID_RESET, ALL_BITS},
    {CW_REG_BUILD, CW_EXPECT_BUILD, ALL_BITS},
    {CW_REG_LOCK, CW_LOCK_RESET, ALL_BITS},
    {CW_REG_CTRL, CW_CTRL_RESET | CW_CTRL_RUN_MASK, ALL_BITS},
    {CW_REG_STATUS, (CW_STATUS_RESET & ~CW_STATUS_SELFTEST_BUSY_MASK) | CW_STATUS_INIT_DONE_MASK |
         CW_STATUS_RUN_MASK, ~CW_STATUS_SELFTEST_BUSY_MASK},
    {CW_REG_MODE, CW_MODE_RESET, ALL_BITS},
    {CW_REG_BOOT_ADDR, CW_BOOT_ADDR_RESET, ALL_BITS},
    {CW_REG_BOOT_ADDR1, CW_BOOT_ADDR1_RESET, ALL_BITS},
    {CW_REG_DEBUG_ADDR, CW_DEBUG_ADDR_RESET, ALL_BITS},
    {CW_REG_CKPT_INTERVAL, CW_CKPT_INTERVAL_RESET, ALL_BITS},
    {CW_REG_BUS_TIMEOUT, CW_BUS_TIMEOUT_RESET, ALL_BITS},
    {CW_REG_SCRUB_INTERVAL, CW_SCRUB_INTERVAL_RESET, ALL_BITS},
    {CW_REG_WDG_CTRL, CW_WDG_CTRL_RESET, ALL_BITS},
    {CW_REG_WDG_MIN, CW_WDG_MIN_RESET, ALL_BITS},
    {CW_REG_WDG_MAX, CW_WDG_MAX_RESET, ALL_BITS},
    {CW_REG_WDG_KICK, CW_WDG_KICK_RESET, ALL_BITS},
    {CW_REG_REACT_TIMEOUT, CW_REACT_TIMEOUT_RESET, ALL_BITS},
    {CW_REG_ERRPIN_PERIOD, CW_ERRPIN_PERIOD_RESET, ALL_BITS},
    {CW_REG_FAULT_IRQ_EN, CW_FAULT_IRQ_EN_RESET, ALL_BITS},
    {CW_REG_FAULT_STATUS, CW_FAULT_STATUS_RESET, ALL_BITS},
    {CW_REG_FAULT_ACK, CW_FAULT_ACK_RESET, ALL_BITS},
    {CW_REG_FAULT_FIRST, CW_FAULT_FIRST_RESET, ALL_BITS},
    {CW_REG_ALARM_COUNT, CW_ALARM_COUNT_RESET, ALL_BITS},
    {CW_REG_ROLLBACK_COUNT, CW_ROLLBACK_COUNT_RESET, ALL_BITS},
    {CW_REG_CORR_COUNT, CW_CORR_COUNT_RESET, ALL_BITS},
    {CW_REG_ECC_ADDR, CW_ECC_ADDR_RESET, ALL_BITS},
    {CW_REG_BUS_ERR_ADDR, CW_BUS_ERR_ADDR_RESET, ALL_BITS},
    {CW_REG_CKPT_COUNT, CW_CKPT_COUNT_RESET, 0},
    {CW_REG_CKPT_HOLD, CW_CKPT_HOLD_RESET, 0},
    {CW_REG_RUN_CYCLES, CW_RUN_CYCLES_RESET, 0},
    {CW_REG_LAST_RECOVERY, CW_LAST_RECOVERY_RESET, ALL_BITS},
    {CW_REG_SELFTEST_STATUS,
     (CW_SELFTEST_STATUS_RESET & ~CW_SELFTEST_BUSY_MASK) | CW_SELFTEST_BOOT_DONE_MASK |
         (1u << CW_SELFTEST_PASS_SHIFT),
     ~(CW_SELFTEST_BUSY_MASK | CW_SELFTEST_PERIODIC_MASK | CW_SELFTEST_NEXT_LANE_MASK |
       CW_SELFTEST_NEXT_SIDE_MASK)},
    {CW_REG_SELFTEST_PERIOD, CW_SELFTEST_PERIOD_RESET, ALL_BITS},
    {CW_REG_ECC_INJECT, CW_ECC_INJECT_RESET, ALL_BITS},
    {CW_REG_SAFE_REQ, CW_SAFE_REQ_RESET, ALL_BITS},
};

#define EXPECTATIONS (sizeof expected / sizeof expected[0])

/* nonzero result: index of the first register that differs, plus one */
int main(void) {
  uint32_t cycles_before = CW_REG_READ(CW_REG_RUN_CYCLES);

  for (unsigned index = 0; index < EXPECTATIONS; index++) {
    uint32_t value = CW_REG_READ(expected[index].offset);
    if ((value ^ expected[index].value) & expected[index].mask) return (int)index + 1;
  }

  /* run cycles advance */
  if (CW_REG_READ(CW_REG_RUN_CYCLES) <= cycles_before) return (int)EXPECTATIONS + 1;

  return 0;
}
