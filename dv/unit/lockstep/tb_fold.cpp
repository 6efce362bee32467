#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vcw_tap_fold.h"
#include "verilated.h"

namespace {

constexpr int kTapWords = 27;
constexpr int kWordBits = 64;
constexpr int kTapBits = kTapWords * kWordBits;

using Tap = std::vector<bool>;

int failures = 0;
int checks = 0;

// fold bit i is the XOR of bit (i - w) mod 64 of every tap word w
uint64_t reference_fold(const Tap &tap) {
  uint64_t fold = 0;
  for (int bit = 0; bit < kWordBits; bit++) {
    bool value = false;
    for (int word = 0; word < kTapWords; word++) {
      int source = ((bit - word) % kWordBits + kWordBits) % kWordBits;
      value ^= tap[word * kWordBits + source];
    }
    if (value) fold |= uint64_t(1) << bit;
  }
  return fold;
}

uint64_t design_fold(Vcw_tap_fold &top, const Tap &tap) {
  for (int i = 0; i < kTapBits / 32; i++) {
    uint32_t chunk = 0;
    for (int bit = 0; bit < 32; bit++)
      if (tap[i * 32 + bit]) chunk |= 1u << bit;
    top.fold_tap[i] = chunk;
  }
  top.eval();
  return top.fold_value;
}

Tap random_tap(std::mt19937_64 &random) {
  Tap tap(kTapBits);
  for (int i = 0; i < kTapBits; i++) tap[i] = random() & 1;
  return tap;
}

// the fold of base with the difference applied must match the reference and differ from the fold of base
void check_difference(Vcw_tap_fold &top, const Tap &base, uint64_t base_fold, const std::vector<int> &bits,
                      const char *kind) {
  Tap tap = base;
  for (int bit : bits) tap[bit] = !tap[bit];
  uint64_t got = design_fold(top, tap);
  uint64_t want = reference_fold(tap);
  checks++;
  if (got != want || got == base_fold) {
    if (failures < 20) {
      std::printf("FAIL %s difference at tap bit", kind);
      for (int bit : bits) std::printf(" %d", bit);
      std::printf(": fold %016llx, reference %016llx, undisturbed %016llx\n", (unsigned long long)got,
                  (unsigned long long)want, (unsigned long long)base_fold);
    }
    failures++;
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  VerilatedContext context;
  Vcw_tap_fold top(&context);
  std::mt19937_64 random(11);

  // idle tap folds to zero
  Tap zero(kTapBits, false);
  if (design_fold(top, zero) != 0) {
    std::printf("FAIL all-zero tap folds to %016llx\n", (unsigned long long)top.fold_value);
    failures++;
  }

  // random taps against the reference
  for (int trial = 0; trial < 500; trial++) {
    Tap tap = random_tap(random);
    uint64_t got = design_fold(top, tap);
    uint64_t want = reference_fold(tap);
    checks++;
    if (got != want) {
      if (failures < 20)
        std::printf("FAIL random tap %d: fold %016llx, reference %016llx\n", trial, (unsigned long long)got,
                    (unsigned long long)want);
      failures++;
    }
  }

  // every single and adjacent double difference, on a zero and two random bases
  std::vector<Tap> bases = {zero, random_tap(random), random_tap(random)};
  for (const Tap &base : bases) {
    uint64_t base_fold = design_fold(top, base);
    if (base_fold != reference_fold(base)) {
      std::printf("FAIL base fold %016llx\n", (unsigned long long)base_fold);
      failures++;
    }
    for (int bit = 0; bit < kTapBits; bit++) check_difference(top, base, base_fold, {bit}, "single");
    for (int word = 0; word + 1 < kTapWords; word++)
      for (int bit = 0; bit < kWordBits; bit++)
        check_difference(top, base, base_fold, {word * kWordBits + bit, (word + 1) * kWordBits + bit},
                         "neighbouring-word");
    for (int word = 0; word < kTapWords; word++)
      for (int bit = 0; bit + 1 < kWordBits; bit++)
        check_difference(top, base, base_fold, {word * kWordBits + bit, word * kWordBits + bit + 1},
                         "neighbouring-bit");
  }

  std::printf("%s: %d checks, %d failure(s)\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
