#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "cw_dcls_regs.h"
#include "tb.h"

// state hashes of the fault-free run are kept at this spacing of run cycles
constexpr uint64_t kHashSpacing = 256;

// cycles run after the end store retires, so that a late alarm is still seen
constexpr uint64_t kEndDrain = 16;
constexpr uint64_t kSafeDrain = 64;

// a retirement this long after an alarm can only come from the resumed program
constexpr uint64_t kResumeGap = 16;

// cycles after the end store, or after a resume past it, by which the end loop of the program is reached
constexpr uint64_t kSettle = 64;

struct Flip {
  std::string id;
  int core = 0;
  std::string signal;
  int bit = 0;
  double position = 0;
  uint64_t cycle = 0;
  size_t flop = 0;
};

// one flop signal of a core, as listed by the elaboration
struct Flop {
  int core;
  std::string signal;
  int width;
  std::vector<int> bits;
  const Probe *probe = nullptr;
};

struct FinalState {
  std::vector<uint32_t> dtcm;
  std::vector<uint32_t> gprs;
  std::vector<AxiAccess> axi;
  std::vector<RetireEvent> trace;
  uint64_t end_code = 0;
};

struct GoldenRun {
  size_t main_words = 0;
  size_t checker_words = 0;
  size_t third_words = 0;
  std::vector<uint32_t> outputs;
  std::vector<uint64_t> hashes;
  std::vector<uint64_t> taps;
  std::vector<uint64_t> stores;
  uint64_t end_cycle = 0;
  uint64_t retired = 0;
  uint32_t fault_status = 0;
  uint32_t ckpt_hold = 0;
  uint32_t run_cycles = 0;
  uint32_t ckpt_count = 0;
  uint64_t device_accesses = 0;
  uint64_t device_cycles = 0;
  FinalState final;
  FinalState settled;
};

bool save_golden(const std::string &path, const GoldenRun &golden);
bool load_golden(const std::string &path, GoldenRun &golden);
