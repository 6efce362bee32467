#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <vector>

#include "Vcw_fold_harness.h"

int main() {
  Vcw_fold_harness top;
  const int fold_bits = 14;
  const uint32_t fold_values = 1u << fold_bits;
  std::mt19937_64 rng(7);
  int failures = 0;

  // single-bit errors at every address
  uint64_t single_checked = 0;
  for (uint32_t address = 0; address < fold_values; ++address) {
    for (int bit = 0; bit < fold_bits; ++bit) {
      top.fold_data = rng();
      top.fold_write_addr = address;
      top.fold_read_addr = address ^ (1u << bit);
      top.eval();
      ++single_checked;
      if (!top.fold_double || top.fold_single) {
        if (failures < 10) std::printf("ERROR address 0x%04x bit %d not uncorrectable\n", address, bit);
        ++failures;
      }
    }
  }
  std::printf("single-bit address errors: %llu checked\n", static_cast<unsigned long long>(single_checked));

  // every difference pattern; the code is linear, so each pattern is also tried at
  // random base addresses and data to show the outcome does not depend on them
  std::map<const char *, std::vector<uint32_t>> missed;
  int by_weight_total[fold_bits + 1] = {};
  int by_weight_missed[fold_bits + 1] = {};
  for (uint32_t difference = 1; difference < fold_values; ++difference) {
    const char *outcome = nullptr;
    for (int trial = 0; trial < 4; ++trial) {
      const uint32_t base = static_cast<uint32_t>(rng()) & (fold_values - 1);
      top.fold_data = rng();
      top.fold_write_addr = base;
      top.fold_read_addr = base ^ difference;
      top.eval();
      const char *seen = top.fold_double ? "uncorrectable" : (top.fold_single ? "taken as a single-bit error" : "not detected");
      if (outcome && outcome != seen) {
        std::printf("ERROR difference 0x%04x gives different outcomes\n", difference);
        ++failures;
      }
      outcome = seen;
    }
    const int weight = __builtin_popcount(difference);
    ++by_weight_total[weight];
    if (outcome[0] != 'u') {
      missed[outcome].push_back(difference);
      ++by_weight_missed[weight];
    }
  }

  int missed_total = 0;
  for (const auto &entry : missed) missed_total += static_cast<int>(entry.second.size());
  std::printf("address differences: %u, not reported as uncorrectable: %d\n", fold_values - 1, missed_total);
  for (int weight = 1; weight <= fold_bits; ++weight) {
    std::printf("  %2d bits wrong: %5d patterns, %4d not uncorrectable\n", weight, by_weight_total[weight],
                by_weight_missed[weight]);
    if (weight <= 3 && by_weight_missed[weight] != 0) {
      std::printf("ERROR an address wrong in %d bits is not always uncorrectable\n", weight);
      ++failures;
    }
  }
  for (const auto &entry : missed) {
    std::printf("%s (%zu):", entry.first, entry.second.size());
    for (size_t index = 0; index < entry.second.size(); ++index) {
      std::printf("%s0x%04x", index % 12 ? " " : "\n  ", entry.second[index]);
    }
    std::printf("\n");
  }
  std::printf("fold: %s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
