#ifndef SPLIT_H
#define SPLIT_H

#include "cw_test.h"

/* software interrupt lines, one word per hart, at the clint layout that spike also models */
#define SPLIT_MSIP_BASE 0x02000000u

/* device memory of each hart, and one address both harts write */
#define SPLIT_RAM0 0x60000000u
#define SPLIT_RAM1 0x60010000u
#define SPLIT_RAM_BYTES 0x1000u
#define SPLIT_SHARED 0x60020000u

/* both harts start with the same contention loop, so they meet on the bus */
#define SPLIT_CONTEND_ROUNDS 64

/* per-hart interrupt sources of the testbench: mtimecmp at the clint layout, an external line and a
   timer force that either hart can raise, the timer period of the test, and the lines as driven in
   their mip positions */
#define SPLIT_MTIMECMP(h) (0x02004000u + 8u * (uint32_t)(h))
#define SPLIT_EXT_LINE(h) (0x02010000u + 4u * (uint32_t)(h))
#define SPLIT_TIMER_FORCE(h) (0x02010008u + 4u * (uint32_t)(h))
#define SPLIT_TIMER_PERIOD(h) (0x02010010u + 8u * (uint32_t)(h))
#define SPLIT_LINES(h) (0x02010020u + 4u * (uint32_t)(h))

#define MIP_MSIP (1u << 3)
#define MIP_MTIP (1u << 7)
#define MIP_MEIP (1u << 11)
#define MSTATUS_MIE (1u << 3)

/* register both harts write */
#define SPLIT_REG_SCRUB_INTERVAL (CW_REGS_BASE + 0x02Cu)

/* the other hart's half of each tcm */
#define SPLIT_HALF 0x8000u

static volatile uint64_t split_irq_count;
static volatile uint64_t split_fault_count;
static volatile uint64_t split_fault_cause;
static volatile uint64_t split_fault_tval;
static volatile uint64_t split_timer_count;
static volatile uint64_t split_ext_count;
static volatile uint64_t split_timer_deadline;
static uint64_t split_timer_period;

static inline uint64_t split_hart(void) { return CSR_READ(mhartid); }

static inline volatile uint32_t *split_msip(void) {
  return (volatile uint32_t *)(uintptr_t)(SPLIT_MSIP_BASE + 4u * (uint32_t)split_hart());
}

/* Deadlines lie on a grid of the period, so harts with the same period see their timer lines rise
   in the same cycle. */
static void split_timer_rearm(void) {
  uint64_t hart = split_hart();
  uint64_t now = CSR_READ(time);
  split_timer_deadline = (now / split_timer_period + 1) * split_timer_period;
  MMIO64(SPLIT_MTIMECMP(hart)) = split_timer_deadline;
  (void)MMIO64(SPLIT_MTIMECMP(hart));
}

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  if (mcause == (MCAUSE_INTERRUPT | 7u)) {
    MMIO32(SPLIT_TIMER_FORCE(split_hart())) = 0;
    split_timer_rearm();
    (void)MMIO32(SPLIT_LINES(split_hart()));
    split_timer_count++;
    return mepc;
  }
  if (mcause == (MCAUSE_INTERRUPT | 11u)) {
    MMIO32(SPLIT_EXT_LINE(split_hart())) = 0;
    (void)MMIO32(SPLIT_LINES(split_hart()));
    split_ext_count++;
    return mepc;
  }
  if (mcause == (MCAUSE_INTERRUPT | 3u)) {
    *split_msip() = 0;
    /* read back, so the line is low before mret */
    (void)*split_msip();
    split_irq_count++;
    return mepc;
  }
  if (mcause == 1 || mcause == 5 || mcause == 7) {
    split_fault_count++;
    split_fault_cause = mcause;
    split_fault_tval = mtval;
    /* a fetch fault returns to the caller, a load or store fault skips its instruction */
    if (mcause == 1) return frame->x[1];
    return mepc + (((*(volatile uint16_t *)(uintptr_t)mepc) & 3u) == 3u ? 4u : 2u);
  }
  cw_exit(0x100u | (mcause & 0xffu));
}

/* The line is raised and read back with interrupts off, so it is pending on the island as in
   spike, and the interrupt is taken right after the instruction that sets mstatus.MIE. */
static void split_soft_interrupt(void) {
  CSR_SET(mie, 1u << 3);
  *split_msip() = 1;
  (void)*split_msip();
  CSR_SET(mstatus, 1u << 3);
  CSR_CLEAR(mstatus, 1u << 3);
}

/* device traffic on the hart's own memory, returned as a checksum */
static uint64_t split_device_traffic(uint32_t base, int rounds, uint64_t seed) {
  uint64_t sum = 0;
  for (int round = 0; round < rounds; round++) {
    uint32_t offset = (uint32_t)((seed >> 3) % (SPLIT_RAM_BYTES - 8)) & ~7u;
    MMIO64(base + offset) = seed;
    MMIO32(base + ((offset + 16) % SPLIT_RAM_BYTES)) = (uint32_t)(seed >> 7);
    MMIO8(base + ((offset + 37) % SPLIT_RAM_BYTES)) = (uint8_t)seed;
    sum += MMIO64(base + offset);
    sum ^= MMIO32(base + ((offset + 16) % SPLIT_RAM_BYTES));
    sum += MMIO8(base + ((offset + 37) % SPLIT_RAM_BYTES));
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
  }
  return sum;
}

/* Both harts write the shared address and the shared register, tagged with the hart. In
   between, hart 0 reads and hart 1 writes its own device memory. Their responses return on
   different channels with random latency, so the register writes of the two harts meet now
   and then. */
static void split_contend(int rounds) {
  uint64_t hart = split_hart();
  for (int round = 0; round < rounds; round++) {
    MMIO64(SPLIT_SHARED) = (hart << 32) | (uint64_t)round;
    if (hart)
      MMIO64(SPLIT_RAM1 + 8u * (uint32_t)round) = (uint64_t)round;
    else
      (void)MMIO64(SPLIT_RAM0 + 8u * (uint32_t)round);
    MMIO32(SPLIT_REG_SCRUB_INTERVAL) = (uint32_t)(0x100u * (hart + 1) + (uint32_t)round);
  }
}

/* loads and a fetch in the other hart's half end in access faults */
static void split_other_half(uint32_t own_itcm, uint32_t own_dtcm) {
  uint32_t other_itcm = own_itcm ^ SPLIT_HALF;
  uint32_t other_dtcm = own_dtcm ^ SPLIT_HALF;
  uint64_t before = split_fault_count;
  (void)MMIO64(other_dtcm + 0x100);
  (void)MMIO32(other_itcm + 0x40);
  ((void (*)(void))(uintptr_t)(other_itcm + 0x200))();
  CHECK(split_fault_count == before + 3, 0x40);
  CHECK(split_fault_cause == 1 && split_fault_tval == other_itcm + 0x200, 0x41);
}

#endif
