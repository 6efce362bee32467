#pragma once

#include "safety_bench.h"

// every array word and register outside the two cores, found by walking the hierarchy
struct StorageWord {
  vpiHandle handle = nullptr;
  std::string name;
  int width = 0;
  int depth = 0;  // words in its array, zero for a plain register
  size_t row = 0;
};

class DesignState {
 public:
  void collect();
  std::vector<StorageWord> words;

  using Snapshot = std::vector<std::vector<uint32_t>>;
  Snapshot snapshot() const;
  Snapshot snapshot(const std::vector<size_t> &which) const;
  std::vector<uint32_t> read(size_t index) const;
  void write(size_t index, const std::vector<uint32_t> &data);
  void flip(size_t index, int bit);

  // indices of the words of arrays with the given depth
  std::vector<size_t> arrays_of_depth(int depth) const;
  std::vector<size_t> plain_registers() const;

 private:
  void walk(vpiHandle module);
  std::map<std::string, bool> seen_;
};

std::vector<size_t> changed_words(const DesignState::Snapshot &before, const DesignState::Snapshot &after,
                                  const std::vector<size_t> &which);

// the recovery units are built when an undo log of its specified depth is found
bool recovery_units_present(const DesignState &state);

// Feeds the recovery model from the main core's compared outputs and from the AXI ports,
// and restarts the testbench's own output comparison at each resume.
class RecoveryWatch {
 public:
  explicit RecoveryWatch(Bench &bench);
  bool ready() const { return ready_; }
  cw_tlm::Recovery *model() { return bench_.model().recovery(); }

  // cycles seen at the main core
  std::vector<uint64_t> taps;
  std::vector<uint64_t> flushes;
  std::vector<uint64_t> checker_flushes;
  std::vector<uint64_t> resumes;  // first cycle after each flush with the halt released
  uint64_t last_retire = 0;
  uint64_t last_step = 0;
  uint64_t axi_requests = 0;
  uint64_t retirements = 0;

  // called in the cycle of each event, after the model has seen it
  std::function<void(uint64_t cycle)> on_tap;
  std::function<void(uint64_t cycle)> on_resume;
  std::function<void(uint64_t cycle, const cw_tlm::Recovery::Event &event)> on_retire;

  // model violations and the AXI count, reported once at the end
  void finish(const char *what);

 private:
  void sample();
  bool store_insn(uint32_t insn, uint64_t rd_value) const;

  Bench &bench_;
  bool ready_ = false;
  bool trace_ = false;
  const Probe *ret_valid_ = nullptr, *ret_step_ = nullptr, *ret_kind_ = nullptr, *ret_cause_ = nullptr;
  const Probe *ret_input_ = nullptr, *ret_data_ = nullptr, *ret_insn_ = nullptr;
  const Probe *dev_valid_ = nullptr, *dev_addr_ = nullptr, *dev_size_ = nullptr, *dev_write_ = nullptr;
  const Probe *dev_wdata_ = nullptr, *dev_rsp_ = nullptr;
  const Probe *hold_ = nullptr, *tap_ = nullptr, *flush_ = nullptr, *halt_ = nullptr, *checker_flush_ = nullptr;
  const Probe *fetch_ = nullptr, *wfi_ = nullptr;

  bool last_dev_ = false, last_flush_ = false, last_checker_flush_ = false;
  bool held_ = false, tapped_in_hold_ = false;
  bool device_open_ = false, device_answered_ = false, device_register_ = false;
  bool awaiting_resume_ = false;
  bool last_arvalid_ = false, last_awvalid_ = false;
  bool axi_open_ = false, axi_late_ = false;
  bool awaiting_issue_ = false;
  uint32_t open_address_ = 0;
  size_t noted_violations_ = 0;
  bool noted_escalation_ = false;
};
