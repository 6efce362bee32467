#include "cw_test.h"

volatile uint64_t trap_cause[8], trap_value[8];
volatile unsigned trap_count;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  trap_cause[trap_count & 7] = mcause;
  trap_value[trap_count & 7] = mtval;
  trap_count++;
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

int main(void) {
  uint32_t ram = TB_RAM_BASE;

  // every width to plain memory
  MMIO8(ram + 0x10) = 0x5A;
  MMIO16(ram + 0x12) = 0xBEEF;
  MMIO32(ram + 0x14) = 0xCAFEF00Du;
  MMIO64(ram + 0x18) = 0x0123456789ABCDEFull;
  CHECK(MMIO8(ram + 0x10) == 0x5A, 1);
  CHECK(*(volatile int16_t *)(uintptr_t)(ram + 0x12) == (int16_t)0xBEEF, 2);
  CHECK(*(volatile int32_t *)(uintptr_t)(ram + 0x14) == (int32_t)0xCAFEF00D, 3);
  CHECK(MMIO64(ram + 0x18) == 0x0123456789ABCDEFull, 4);
  CHECK(MMIO64(ram + 0x10) == 0xCAFEF00DBEEF005Aull, 5);

  // actuator registers and the slow device
  for (unsigned k = 0; k < 4; k++) MMIO64(TB_ACTUATOR_BASE + 8 * k) = 0x100 + k;
  CHECK(MMIO64(TB_ACTUATOR_BASE + 8) == 0x101, 6);
  MMIO32(TB_SLOW_BASE + 4) = 0x11223344u;
  CHECK(MMIO32(TB_SLOW_BASE + 4) == 0x11223344u, 7);

  // error responses become access faults with the address in mtval
  trap_count = 0;
  (void)MMIO32(TB_SLVERR_BASE);
  (void)MMIO64(TB_DECERR_BASE + 8);
  MMIO16(TB_SLVERR_BASE + 2) = 1;
  MMIO8(TB_DECERR_BASE + 5) = 2;
  (void)MMIO32(0x70000000u);
  CHECK(trap_count == 5, 8);
  CHECK(trap_cause[0] == 5 && trap_value[0] == TB_SLVERR_BASE, 9);
  CHECK(trap_cause[1] == 5 && trap_value[1] == TB_DECERR_BASE + 8, 10);
  CHECK(trap_cause[2] == 7 && trap_value[2] == TB_SLVERR_BASE + 2, 11);
  CHECK(trap_cause[3] == 7 && trap_value[3] == TB_DECERR_BASE + 5, 12);
  CHECK(trap_cause[4] == 5 && trap_value[4] == 0x70000000u, 13);

  // back-to-back stores then loads
  for (unsigned k = 0; k < 8; k++) MMIO32(ram + 0x100 + 4 * k) = k * 0x01010101u;
  uint32_t sum = 0;
  for (unsigned k = 0; k < 8; k++) sum += MMIO32(ram + 0x100 + 4 * k);
  CHECK(sum == 28 * 0x01010101u, 14);
  return 0;
}
