#include "cw_test.h"

#define RR(op, a, b) ({ uint64_t r_; __asm__ volatile(#op " %0, %1, %2" : "=r"(r_) : "r"(a), "r"(b)); r_; })
#define RI(op, a, imm) ({ uint64_t r_; __asm__ volatile(#op " %0, %1, %2" : "=r"(r_) : "r"(a), "i"(imm)); r_; })

static const uint64_t operands[] = {
    0, 1, 2, 0x7FFFFFFFFFFFFFFFull, 0x8000000000000000ull, 0xFFFFFFFFFFFFFFFFull, 0x7FFFFFFFull, 0x80000000ull,
    0xFFFFFFFF80000000ull, 0x123456789ABCDEF0ull, 0xFEDCBA9876543210ull, 63, 64, 31, 32, 0x5555555555555555ull,
};

#define COUNT (sizeof operands / sizeof operands[0])

uint64_t results[COUNT * COUNT];

static uint64_t fold(uint64_t acc, uint64_t value) { return (acc << 7 | acc >> 57) ^ value; }

int main(void) {
  uint64_t acc = 0;
  unsigned slot = 0;

  // register-register forms over every operand pair
  for (unsigned i = 0; i < COUNT; i++) {
    for (unsigned j = 0; j < COUNT; j++) {
      uint64_t a = operands[i], b = operands[j];
      acc = fold(acc, RR(add, a, b));
      acc = fold(acc, RR(sub, a, b));
      acc = fold(acc, RR(sll, a, b));
      acc = fold(acc, RR(slt, a, b));
      acc = fold(acc, RR(sltu, a, b));
      acc = fold(acc, RR(xor, a, b));
      acc = fold(acc, RR(srl, a, b));
      acc = fold(acc, RR(sra, a, b));
      acc = fold(acc, RR(or, a, b));
      acc = fold(acc, RR(and, a, b));
      acc = fold(acc, RR(addw, a, b));
      acc = fold(acc, RR(subw, a, b));
      acc = fold(acc, RR(sllw, a, b));
      acc = fold(acc, RR(srlw, a, b));
      acc = fold(acc, RR(sraw, a, b));
      results[slot++] = acc;
    }
  }

  // immediate forms at the edges of the immediate ranges
  for (unsigned i = 0; i < COUNT; i++) {
    uint64_t a = operands[i];
    acc = fold(acc, RI(addi, a, -2048));
    acc = fold(acc, RI(addi, a, 2047));
    acc = fold(acc, RI(slti, a, -1));
    acc = fold(acc, RI(sltiu, a, -1));
    acc = fold(acc, RI(xori, a, -1));
    acc = fold(acc, RI(ori, a, 0x555));
    acc = fold(acc, RI(andi, a, -16));
    acc = fold(acc, RI(slli, a, 0));
    acc = fold(acc, RI(slli, a, 63));
    acc = fold(acc, RI(srli, a, 1));
    acc = fold(acc, RI(srli, a, 63));
    acc = fold(acc, RI(srai, a, 32));
    acc = fold(acc, RI(srai, a, 63));
    acc = fold(acc, RI(addiw, a, -1));
    acc = fold(acc, RI(addiw, a, 2047));
    acc = fold(acc, RI(slliw, a, 31));
    acc = fold(acc, RI(srliw, a, 31));
    acc = fold(acc, RI(sraiw, a, 31));
    acc = fold(acc, RI(sraiw, a, 0));
  }

  // upper immediates
  uint64_t upper;
  __asm__ volatile("lui %0, 0xFFFFF" : "=r"(upper));
  acc = fold(acc, upper);
  __asm__ volatile("lui %0, 0x80000" : "=r"(upper));
  acc = fold(acc, upper);
  __asm__ volatile("auipc %0, 0x7FFFF" : "=r"(upper));
  acc = fold(acc, upper);
  __asm__ volatile("auipc %0, 0x80000" : "=r"(upper));
  acc = fold(acc, upper);

  // identities from the instruction definitions
  CHECK(RR(sub, RR(add, 5ull, 7ull), 7ull) == 5, 1);
  CHECK(RR(sra, 0x8000000000000000ull, 63ull) == ~0ull, 2);
  CHECK(RR(srl, 0x8000000000000000ull, 127ull) == 1, 3);
  CHECK(RR(addw, 0x7FFFFFFFull, 1ull) == 0xFFFFFFFF80000000ull, 4);
  CHECK(RI(sltiu, 0ull, -1) == 1, 5);
  results[0] ^= acc;
  return 0;
}
