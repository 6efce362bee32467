#include "cw_test.h"

volatile uint64_t trap_cause, trap_value, trap_pc, trap_count;
volatile uint64_t resume_at;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  trap_cause = mcause;
  trap_value = mtval;
  trap_pc = mepc;
  trap_count++;

  // a fetch fault resumes at the return address of the jump that caused it
  if (mcause == 1) return frame->x[1];
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

static void expect(uint64_t count, uint64_t cause, uint64_t value, int code) {
  CHECK(trap_count == count, code);
  CHECK(trap_cause == cause, code + 1);
  CHECK(trap_value == value, code + 2);
}

int main(void) {
  uint64_t scratch = 0;
  trap_count = 0;

  // environment call and breakpoint
  __asm__ volatile("ecall");
  expect(1, 11, 0, 10);
  __asm__ volatile("ebreak");
  CHECK(trap_count == 2 && trap_cause == 3 && trap_value == trap_pc, 20);
  __asm__ volatile(".option push\n\t.option rvc\n\tc.ebreak\n\t.option pop");
  CHECK(trap_count == 3 && trap_cause == 3 && trap_value == trap_pc, 21);

  // illegal encodings
  __asm__ volatile(".word 0xFFFFFFFF");
  expect(4, 2, 0xFFFFFFFF, 30);
  __asm__ volatile(".word 0x0000007F");
  CHECK(trap_count == 5 && trap_cause == 2, 33);
  __asm__ volatile(".half 0x0000");
  CHECK(trap_count == 6 && trap_cause == 2, 34);
  __asm__ volatile(".word 0x42000033");
  CHECK(trap_count == 7 && trap_cause == 2, 35);

  // accesses at and above 4 GiB fault in the core
  __asm__ volatile("ld %0, 0(%1)" : "=r"(scratch) : "r"(0x100000000ull));
  expect(8, 5, 0x100000000ull, 40);
  __asm__ volatile("sd %0, 8(%1)" ::"r"(scratch), "r"(0x8000000000000000ull));
  expect(9, 7, 0x8000000000000008ull, 43);

  // atomics outside the data TCM fault without a bus access
  __asm__ volatile("amoadd.w %0, %1, (%2)" : "=r"(scratch) : "r"(1), "r"(TB_DECERR_BASE + 0x40));
  expect(10, 7, TB_DECERR_BASE + 0x40, 50);
  __asm__ volatile("lr.d %0, (%1)" : "=r"(scratch) : "r"(TB_DECERR_BASE + 0x80));
  CHECK(trap_count == 11 && (trap_cause == 5 || trap_cause == 7) && trap_value == TB_DECERR_BASE + 0x80, 53);

  // fetch from outside the instruction TCM
  __asm__ volatile("jalr ra, 0(%0)" ::"r"(TB_DECERR_BASE + 0x100) : "ra");
  expect(12, 1, TB_DECERR_BASE + 0x100, 60);
  __asm__ volatile("jalr ra, 0(%0)" ::"r"(0x100000000ull) : "ra");
  expect(13, 1, 0x100000000ull, 63);
  return 0;
}
