#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "Vcw_skew.h"
#include "verilated.h"

namespace {

// the skew is built at the checker's depth and at the third core's
#ifndef CW_SKEW_DEPTH
#define CW_SKEW_DEPTH 2
#endif
constexpr int kDepth = CW_SKEW_DEPTH;
constexpr int kWords = 4;  // 100 bits
constexpr uint32_t kTopMask = (1u << 4) - 1;

int failures = 0;

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  VerilatedContext context;
  Vcw_skew top(&context);
  std::mt19937 random(5);
  std::deque<std::vector<uint32_t>> history;
  int reset_cycles = 0;

  top.rst_n = 0;
  top.clk = 0;
  top.eval();
  for (int cycle = 0; cycle < 2000; cycle++) {
    // reset pulses of one to three cycles at random points
    bool reset = cycle < 3 || (cycle > 20 && random() % 97 == 0);
    if (reset) reset_cycles = 1 + random() % 3;
    if (reset_cycles > 0) reset_cycles--;
    top.rst_n = !(reset || reset_cycles > 0);

    std::vector<uint32_t> in(kWords);
    for (auto &word : in) word = random();
    in[kWords - 1] &= kTopMask;
    for (int i = 0; i < kWords; i++) top.skew_in[i] = in[i];
    top.clk = 0;
    top.eval();

    // expected: the input of kDepth cycles ago, or zero where reset intervened
    std::vector<uint32_t> expected(kWords, 0);
    if (history.size() == kDepth) expected = history.front();
    if (!top.rst_n) expected.assign(kWords, 0);
    for (int i = 0; i < kWords; i++) {
      if (top.skew_out[i] != expected[i]) {
        if (failures < 10) std::printf("FAIL cycle %d: word %d is %08x, expected %08x\n", cycle, i, top.skew_out[i], expected[i]);
        failures++;
      }
    }

    top.clk = 1;
    top.eval();
    if (!top.rst_n) {
      history.clear();
      history.assign(kDepth, std::vector<uint32_t>(kWords, 0));
    } else {
      history.push_back(in);
      if (history.size() > kDepth) history.pop_front();
    }
  }
  std::printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
