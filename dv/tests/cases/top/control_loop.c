#include "cw_test.h"

#define ITERATIONS 256
#define TICKS 12
#define PERIOD 2000

volatile uint64_t ticks;
volatile uint64_t next_deadline;
int64_t integral;

// timer interrupt: rearm one period later, and park the timer after the last tick
uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mtval;
  if (mcause != (MCAUSE_INTERRUPT | 7)) cw_exit(0x200 | (mcause & 0xFF));
  ticks++;
  if (ticks < TICKS) {
    next_deadline += PERIOD;
    MMIO64(TB_MTIMECMP_ADDR) = next_deadline;
  } else {
    MMIO64(TB_MTIMECMP_ADDR) = ~0ull;
  }
  return mepc;
}

static int64_t control(int64_t measured, int64_t target) {
  int64_t error = target - measured;
  integral += error;
  if (integral > 100000) integral = 100000;
  if (integral < -100000) integral = -100000;
  int64_t output = 3 * error + integral / 16;
  return output < 0 ? 0 : output > 65535 ? 65535 : output;
}

int main(void) {
  next_deadline = CSR_READ(time) + PERIOD;
  MMIO64(TB_MTIMECMP_ADDR) = next_deadline;
  CSR_SET(mie, 1u << 7);
  CSR_SET(mstatus, 1u << 3);

  for (unsigned k = 0; k < ITERATIONS; k++) {
    uint64_t sample = MMIO64(TB_SENSOR_ADDR);
    CHECK(sample == 0x1000 + 3 * k, 1);
    int64_t output = control((int64_t)sample, 0x1200);
    MMIO64(TB_ACTUATOR_BASE + 8 * (k & 3)) = (uint64_t)output;
    if ((k & 15) == 15) MMIO32(CW_REGS_BASE + CW_REG_WDG_KICK) = CW_WDG_KICK_KEY;
  }

  while (ticks < TICKS) __asm__ volatile("wfi");
  CSR_CLEAR(mstatus, 1u << 3);
  CHECK(MMIO64(TB_SENSOR_COUNT_ADDR) == ITERATIONS, 2);
  return 0;
}
