#include "cw_test.h"

volatile uint64_t trap_cause, trap_value, trap_count;
volatile uint64_t words[4] __attribute__((aligned(32)));

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  trap_cause = mcause;
  trap_value = mtval;
  trap_count++;
  if (mcause == 1) return frame->x[1];
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

static void expect(uint64_t count, uint64_t cause, uint64_t value, int code) {
  CHECK(trap_count == count, code);
  CHECK(trap_cause == cause, code + 1);
  CHECK(trap_value == value, code + 2);
}

static void itcm_target(void) {}

int main(void) {
  uint64_t scratch;
  uintptr_t base = (uintptr_t)words;
  trap_count = 0;

  // misaligned accesses trap in the core
  __asm__ volatile("lw %0, 1(%1)" : "=r"(scratch) : "r"(base));
  expect(1, 4, base + 1, 10);
  __asm__ volatile("ld %0, 4(%1)" : "=r"(scratch) : "r"(base));
  expect(2, 4, base + 4, 13);
  __asm__ volatile("sh %0, 3(%1)" ::"r"(scratch), "r"(base));
  expect(3, 6, base + 3, 16);
  __asm__ volatile("sd %0, 12(%1)" ::"r"(scratch), "r"(base));
  expect(4, 6, base + 12, 19);
  __asm__ volatile("amoadd.d %0, %1, (%2)" : "=r"(scratch) : "r"(1), "r"(base + 4));
  CHECK(trap_count == 5 && (trap_cause == 6 || trap_cause == 7) && trap_value == base + 4, 22);

  // the instruction TCM takes no stores
  uintptr_t text = (uintptr_t)&itcm_target;
  uint32_t before = *(volatile uint32_t *)(text & ~3ull);
  __asm__ volatile("sw zero, 0(%0)" ::"r"(text & ~3ull));
  expect(6, 7, text & ~3ull, 30);
  CHECK(*(volatile uint32_t *)(text & ~3ull) == before, 33);
  __asm__ volatile("amoswap.w %0, zero, (%1)" : "=r"(scratch) : "r"(text & ~3ull));
  expect(7, 7, text & ~3ull, 34);

  // atomics to device memory fault without a bus access
  __asm__ volatile("amoor.d %0, %1, (%2)" : "=r"(scratch) : "r"(1), "r"((uint64_t)TB_RAM_BASE));
  expect(8, 7, TB_RAM_BASE, 40);
  __asm__ volatile("sc.w %0, %1, (%2)" : "=r"(scratch) : "r"(1), "r"((uint64_t)TB_RAM_BASE + 8));
  expect(9, 7, TB_RAM_BASE + 8, 43);
  __asm__ volatile("amoadd.w %0, %1, (%2)" : "=r"(scratch) : "r"(1), "r"((uint64_t)CW_REGS_BASE));
  expect(10, 7, CW_REGS_BASE, 46);

  // fetch is limited to the instruction TCM
  words[0] = 0x00008067;
  __asm__ volatile("fence.i\n\tjalr ra, 0(%0)" ::"r"(base) : "ra", "memory");
  expect(11, 1, base, 50);
  __asm__ volatile("jalr ra, 0(%0)" ::"r"((uint64_t)CW_REGS_BASE) : "ra");
  expect(12, 1, CW_REGS_BASE, 53);
  __asm__ volatile("jalr ra, 0(%0)" ::"r"((uint64_t)TB_RAM_BASE) : "ra");
  expect(13, 1, TB_RAM_BASE, 56);
  return 0;
}
