#include "cw_test.h"

#define BR(op, a, b) \
  ({ \
    uint64_t t_; \
    __asm__ volatile("li %0, 1\n\t" #op " %1, %2, 1f\n\tli %0, 0\n1:" : "=&r"(t_) : "r"(a), "r"(b)); \
    t_; \
  })

static const uint64_t operands[] = {0, 1, ~0ull, 0x8000000000000000ull, 0x7FFFFFFFFFFFFFFFull, 5, 0xFFFFFFFFull};

#define COUNT (sizeof operands / sizeof operands[0])

static __attribute__((noinline)) uint64_t fib(uint64_t n) { return n < 2 ? n : fib(n - 1) + fib(n - 2); }

static __attribute__((noinline)) uint64_t step_a(uint64_t x) { return x * 3 + 1; }
static __attribute__((noinline)) uint64_t step_b(uint64_t x) { return x >> 1; }
static uint64_t (*const steps[2])(uint64_t) = {step_a, step_b};

static __attribute__((noinline)) uint64_t classify(unsigned k) {
  switch (k) {
    case 0: return 11;
    case 1: return 23;
    case 2: return 37;
    case 3: return 41;
    case 4: return 53;
    case 5: return 67;
    case 6: return 71;
    case 7: return 89;
    default: return 97;
  }
}

uint64_t sink;

int main(void) {
  uint64_t taken = 0;

  // every condition over every operand pair
  for (unsigned i = 0; i < COUNT; i++) {
    for (unsigned j = 0; j < COUNT; j++) {
      uint64_t a = operands[i], b = operands[j];
      taken = taken << 1 ^ BR(beq, a, b);
      taken = taken << 1 ^ BR(bne, a, b);
      taken = taken << 1 ^ BR(blt, a, b);
      taken = taken << 1 ^ BR(bge, a, b);
      taken = taken << 1 ^ BR(bltu, a, b);
      taken = taken << 1 ^ BR(bgeu, a, b);
    }
  }
  CHECK(BR(blt, ~0ull, 0ull) == 1 && BR(bltu, ~0ull, 0ull) == 0, 1);

  // compressed branches and jumps
  uint64_t flag;
  __asm__ volatile(
      ".option push\n\t.option rvc\n\t"
      "li %0, 0\n\t"
      "li a5, 0\n\t"
      "c.beqz a5, 1f\n\t"
      "li %0, 99\n"
      "1:\n\t"
      "li a5, 3\n\t"
      "c.bnez a5, 2f\n\t"
      "li %0, 98\n"
      "2:\n\t"
      "c.j 3f\n\t"
      "li %0, 97\n"
      "3:\n\t"
      "la a4, 4f\n\t"
      "c.jr a4\n\t"
      "li %0, 96\n"
      "4:\n\t"
      "la a4, 5f\n\t"
      "c.jalr a4\n\t"
      "li %0, 95\n"
      "5:\n\t"
      "addi %0, %0, 1\n\t"
      ".option pop"
      : "=&r"(flag)
      :
      : "a4", "a5", "ra");
  CHECK(flag == 1, 2);

  // calls, indirect calls, recursion and a jump table
  uint64_t x = 27;
  for (int k = 0; k < 40; k++) x = steps[x & 1](x);
  uint64_t table = 0;
  for (unsigned k = 0; k < 12; k++) table += classify(k);
  CHECK(fib(15) == 610, 3);
  CHECK(table == 11 + 23 + 37 + 41 + 53 + 67 + 71 + 89 + 4 * 97, 4);
  sink = taken ^ x ^ table;
  return 0;
}
