#include "cw_test.h"

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_NA4 0x10
#define PMP_NAPOT 0x18

volatile uint64_t trap_cause, trap_value, trap_count, trap_mode;
volatile uint64_t guarded[4] __attribute__((aligned(32)));
volatile uint64_t shared_word;

// ecall with a7 = 1 from user mode asks to continue in machine mode
uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  trap_cause = mcause;
  trap_value = mtval;
  trap_mode = (CSR_READ(mstatus) >> 11) & 3;
  trap_count++;
  if (mcause == 8 && frame->x[17] == 1) CSR_SET(mstatus, 3ull << 11);
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

static void enter_user(void) {
  CSR_CLEAR(mstatus, 3ull << 11);
  __asm__ volatile(
      "la t0, 1f\n\t"
      "csrw mepc, t0\n\t"
      "mret\n"
      "1:" ::: "t0", "memory");
}

static void leave_user(void) {
  __asm__ volatile("li a7, 1\n\tecall" ::: "a7", "memory");
}

int main(void) {
  trap_count = 0;

  // machine-mode ecall
  __asm__ volatile("ecall");
  CHECK(trap_count == 1 && trap_cause == 11 && trap_mode == 3, 1);

  // user mode gets everything except the guarded words
  CSR_WRITE(pmpaddr0, ((uintptr_t)guarded >> 2) | 0x3);
  CSR_WRITE(pmpaddr1, ~0ull >> 10);
  CSR_WRITE(pmpcfg0, (uint64_t)(PMP_NAPOT) | (uint64_t)(PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8);

  enter_user();
  shared_word = 41;
  shared_word = shared_word + 1;
  __asm__ volatile("ecall");
  __asm__ volatile("csrr t0, mscratch" ::: "t0");
  __asm__ volatile("mret");
  uint64_t blocked = guarded[1];
  guarded[2] = 5;
  leave_user();

  CHECK(trap_count == 7, 2);
  CHECK(shared_word == 42, 3);
  CHECK(trap_cause == 8, 4);
  CHECK(guarded[2] == 0, 5);
  (void)blocked;

  // wfi from user mode with TW set is illegal
  CSR_SET(mstatus, 1ull << 21);
  enter_user();
  __asm__ volatile("wfi");
  leave_user();
  CSR_CLEAR(mstatus, 1ull << 21);
  CHECK(trap_count == 9, 6);

  // machine mode is not bound by unlocked entries
  guarded[3] = 7;
  CHECK(guarded[3] == 7, 7);
  CSR_WRITE(pmpcfg0, 0);
  return 0;
}
