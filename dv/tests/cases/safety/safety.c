#include "cw_test.h"

#define REG_SCRUB_INTERVAL 0x02Cu

// patched through the TCM window before RUN
volatile uint32_t mode = 0;
volatile uint32_t iterations = 200;
volatile uint64_t argument = 0;

volatile uint64_t keep[64];
volatile uint64_t counter[16];
volatile uint64_t trap_cause, trap_value, trap_count, irq_count;
volatile uint64_t result[4];

// Never called. The shifted build sets SAFETY_PAD to move every function behind it by that
// many compressed nops, so that a fault meets the loops at another point.
#if defined(SAFETY_PAD) && SAFETY_PAD > 0
#define PAD_TEXT(count) #count
#define PAD_COUNT(count) PAD_TEXT(count)
void layout_pad(void) { __asm__ volatile(".rept " PAD_COUNT(SAFETY_PAD) "\n c.nop\n .endr"); }
#endif

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  if (mcause & MCAUSE_INTERRUPT) {
    irq_count++;
    CSR_CLEAR(mie, 1u << 11);
    return mepc;
  }
  trap_cause = mcause;
  trap_value = mtval;
  trap_count++;
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

void wfi_after_run(void);
void loads_after_runs(uintptr_t base, uintptr_t stride);
void open_load_runs(void);
uint64_t input_reads(uint32_t count);

static void delay(unsigned count) {
  for (volatile unsigned i = 0; i < count; i++) {
  }
}

// dtcm amo and store, an input read and a device store every 32 iterations
static void recover_loop(void) {
  uint64_t last = 0, monotonic = 1;
  for (unsigned i = 0; i < 64; i++) keep[i] = i;
  for (unsigned i = 0; i < 16; i++) counter[i] = 0;
  CSR_SET(mie, 1u << 11);
  CSR_SET(mstatus, 1u << 3);
  for (uint32_t n = 0; n < iterations; n++) {
    __atomic_fetch_add(&counter[n & 15], n + 1, __ATOMIC_RELAXED);
    keep[n & 63] = keep[n & 63] * 3 + n;
    uint64_t now = CSR_READ(time);
    if (now < last) monotonic = 0;
    last = now;
    if ((n & 31) == 31) MMIO64(TB_RAM_BASE + 8 * ((n >> 5) & 63)) = keep[n & 63];
  }
  CSR_CLEAR(mstatus, 1u << 3);
  result[0] = monotonic;
  result[1] = iterations;
  result[2] = MMIO64(TB_RAM_BASE + 8);
}

static uint64_t traffic(void) {
  uint64_t sum = 1;
  for (unsigned i = 0; i < 64; i++) keep[i] = 0x5A5A000000000000ull ^ (i * 0x0101010101ull);
  for (unsigned i = 0; i < 16; i++) counter[i] = 0;
  CSR_SET(mie, 1u << 11);
  CSR_SET(mstatus, 1u << 3);
  for (uint32_t n = 0; n < iterations; n++) {
    counter[n & 15] += n;
    MMIO64(TB_RAM_BASE + 8 * (n & 63)) = n * 3 + sum;
    sum += MMIO64(TB_RAM_BASE + 8 * ((n + 1) & 63));
    sum = sum * 0x9E3779B97F4A7C15ull + sum / (n + 3);
  }
  CSR_CLEAR(mstatus, 1u << 3);
  return sum;
}

int main(void) {
  switch (mode) {
    case 0:
      result[0] = traffic();
      break;
    case 1:
      delay(20);
      MMIO32(CW_REGS_BASE + REG_SCRUB_INTERVAL) = 0x1234;
      result[0] = MMIO32(CW_REGS_BASE + REG_SCRUB_INTERVAL);
      delay(20);
      result[1] = MMIO32(CW_REGS_BASE + REG_SCRUB_INTERVAL);
      break;
    case 2:
      trap_count = 0;
      result[0] = MMIO64(TB_SLOW_BASE);
      delay(300);
      result[1] = MMIO64(TB_SLOW_BASE + 8);
      delay(300);
      break;
    case 3:
      trap_count = 0;
      result[0] = *(volatile uint64_t *)(uintptr_t)argument;
      break;
    case 5:
      recover_loop();
      break;
    case 6:
      irq_count = 0;
      wfi_after_run();
      result[0] = irq_count;
      break;
    case 7:
      loads_after_runs(TB_SLOW_BASE, 8);
      break;
    case 8:
      trap_count = 0;
      open_load_runs();
      result[0] = trap_count;
      result[1] = trap_cause;
      // the open transaction must close before the end store
      delay(iterations);
      break;
    case 9:
      result[0] = input_reads(iterations);
      result[1] = iterations;
      break;
    default:
      for (;;) counter[0]++;
  }
  return 0;
}
