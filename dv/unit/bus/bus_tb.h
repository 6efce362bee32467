#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "verilated.h"

// pass and fail bookkeeping shared by the bus testbenches
struct TestLog {
  int passed = 0;
  int failed = 0;
  int errors_in_test = 0;
  std::string name;

  void begin(const std::string& test_name) {
    name = test_name;
    errors_in_test = 0;
  }

  void check(bool cond, const char* fmt, ...) {
    if (cond) return;
    errors_in_test++;
    if (errors_in_test > 8) return;
    va_list args;
    va_start(args, fmt);
    std::fprintf(stderr, "  [%s] ", name.c_str());
    std::vfprintf(stderr, fmt, args);
    std::fprintf(stderr, "\n");
    va_end(args);
  }

  void end() {
    if (errors_in_test == 0) {
      passed++;
      std::printf("PASS %s\n", name.c_str());
    } else {
      failed++;
      std::printf("FAIL %s (%d mismatches)\n", name.c_str(), errors_in_test);
    }
  }

  int finish(const char* bench) {
    std::printf("%s: %d passed, %d failed\n", bench, passed, failed);
    return failed == 0 ? 0 : 1;
  }
};

static inline uint32_t seed_from_args(int argc, char** argv, uint32_t fallback) {
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) return static_cast<uint32_t>(std::strtoul(arg.c_str() + 6, nullptr, 0));
  }
  return fallback;
}

// bound assertions report through the context instead of stopping the run
static inline void sva_check(VerilatedContext* context, TestLog* log, uint64_t cycle) {
  if (context->gotError()) {
    log->check(false, "cycle %lu assertion failed", static_cast<unsigned long>(cycle));
    context->gotError(false);
    context->gotFinish(false);
  }
}
