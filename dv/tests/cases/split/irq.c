#include "split.h"

#define IRQ_PASSES 600
#define IRQ_TIMER_WANTED 6
#define IRQ_EXT_WANTED 6
#define IRQ_CROSS_WANTED 4

static uint64_t table[32];
static volatile uint64_t cross_count;

/* Raises the other hart's external line and timer force with interrupts off, then checks that
   mip shows this hart's own lines only. The lines are read before and after, and a stretch in
   which they did not change is counted when the other hart's lines were high and ours were not. */
static void irq_cross_check(void) {
  uint64_t hart = split_hart(), other = hart ^ 1;
  CSR_CLEAR(mstatus, MSTATUS_MIE);
  MMIO32(SPLIT_EXT_LINE(other)) = 1;
  MMIO32(SPLIT_TIMER_FORCE(other)) = 1;
  uint32_t own_before = MMIO32(SPLIT_LINES(hart));
  uint32_t other_before = MMIO32(SPLIT_LINES(other));
  uint64_t pending = CSR_READ(mip) & (MIP_MSIP | MIP_MTIP | MIP_MEIP);
  uint32_t own_after = MMIO32(SPLIT_LINES(hart));
  uint32_t other_after = MMIO32(SPLIT_LINES(other));
  if (own_before == own_after) {
    CHECK(pending == own_before, 0x60);
    uint32_t both = MIP_MTIP | MIP_MEIP;
    if ((other_before & other_after & both) == both && (own_before & both) != both) cross_count++;
  }
  CSR_SET(mstatus, MSTATUS_MIE);
}

/* run on both harts: timer and external interrupts from the hart's own lines, device traffic on
   the shared bus and waits in wfi */
int main(void) {
  uint64_t hart = split_hart();
  uint32_t ram = hart ? SPLIT_RAM1 : SPLIT_RAM0;
  uint64_t sum = hart;

  split_contend(8);
  split_timer_period = MMIO64(SPLIT_TIMER_PERIOD(hart));
  CHECK(split_timer_period != 0, 2);
  split_timer_rearm();
  CSR_SET(mie, MIP_MEIP | MIP_MTIP);
  CSR_SET(mstatus, MSTATUS_MIE);

  for (int pass = 0; pass < IRQ_PASSES; pass++) {
    if (split_timer_count >= IRQ_TIMER_WANTED && split_ext_count >= IRQ_EXT_WANTED &&
        cross_count >= IRQ_CROSS_WANTED)
      break;
    sum += split_device_traffic(ram, 2, sum + (uint64_t)pass);
    for (int i = 0; i < 32; i++) {
      table[i] = table[i] * 31 + sum;
      sum ^= table[(i * 5) & 31] >> 3;
    }
    if ((pass & 3) == 1) irq_cross_check();
    if ((pass & 7) == 6) __asm__ volatile("wfi");
  }

  /* quiet before the end store, so no handler runs after it */
  CSR_CLEAR(mstatus, MSTATUS_MIE);
  CSR_WRITE(mie, 0);
  MMIO64(SPLIT_MTIMECMP(hart)) = ~0ull;
  CHECK(split_timer_count >= IRQ_TIMER_WANTED, 3);
  CHECK(split_ext_count >= IRQ_EXT_WANTED, 4);
  CHECK(cross_count >= IRQ_CROSS_WANTED, 5);
  MMIO64(ram) = sum;
  return 0;
}
