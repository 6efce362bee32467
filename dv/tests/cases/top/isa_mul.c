#include "cw_test.h"

#define RR(op, a, b) ({ uint64_t r_; __asm__ volatile(#op " %0, %1, %2" : "=r"(r_) : "r"(a), "r"(b)); r_; })

static const uint64_t operands[] = {
    0, 1, 2, 3, 0x7FFFFFFFFFFFFFFFull, 0x8000000000000000ull, 0xFFFFFFFFFFFFFFFFull, 0xFFFFFFFFFFFFFFFEull,
    0x7FFFFFFFull, 0x80000000ull, 0xFFFFFFFF80000000ull, 0xFFFFFFFFull, 0x123456789ABCDEF0ull, 0x00000000DEADBEEFull,
};

#define COUNT (sizeof operands / sizeof operands[0])

static uint64_t fold(uint64_t acc, uint64_t value) { return (acc << 13 | acc >> 51) + value; }

uint64_t sink;

int main(void) {
  uint64_t acc = 0;

  for (unsigned i = 0; i < COUNT; i++) {
    for (unsigned j = 0; j < COUNT; j++) {
      uint64_t a = operands[i], b = operands[j];
      acc = fold(acc, RR(mul, a, b));
      acc = fold(acc, RR(mulh, a, b));
      acc = fold(acc, RR(mulhsu, a, b));
      acc = fold(acc, RR(mulhu, a, b));
      acc = fold(acc, RR(mulw, a, b));
      acc = fold(acc, RR(div, a, b));
      acc = fold(acc, RR(divu, a, b));
      acc = fold(acc, RR(rem, a, b));
      acc = fold(acc, RR(remu, a, b));
      acc = fold(acc, RR(divw, a, b));
      acc = fold(acc, RR(divuw, a, b));
      acc = fold(acc, RR(remw, a, b));
      acc = fold(acc, RR(remuw, a, b));
    }
  }

  // back-to-back dependent products and quotients
  uint64_t x = 0x0123456789ABCDEFull;
  for (int k = 0; k < 32; k++) {
    x = RR(mul, x, x + 3);
    x = RR(divu, x, (x & 0xFF) + 1) + RR(rem, x, 7ull);
    acc = fold(acc, x);
  }

  // division corner cases fixed by the M extension
  CHECK(RR(div, 5ull, 0ull) == ~0ull, 1);
  CHECK(RR(divu, 5ull, 0ull) == ~0ull, 2);
  CHECK(RR(rem, 5ull, 0ull) == 5, 3);
  CHECK(RR(div, 0x8000000000000000ull, ~0ull) == 0x8000000000000000ull, 4);
  CHECK(RR(rem, 0x8000000000000000ull, ~0ull) == 0, 5);
  CHECK(RR(divw, 0x80000000ull, ~0ull) == 0xFFFFFFFF80000000ull, 6);
  CHECK(RR(mulhu, ~0ull, ~0ull) == 0xFFFFFFFFFFFFFFFEull, 7);
  CHECK(RR(mulh, ~0ull, ~0ull) == 0, 8);
  CHECK(RR(mulhsu, ~0ull, ~0ull) == ~0ull, 9);
  sink = acc;
  return 0;
}
