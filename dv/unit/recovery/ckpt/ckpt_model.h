#pragma once

#include <array>
#include <cstdint>

namespace ckpt {

constexpr int kArchWords = 58;
constexpr int kTapWords = 27;
constexpr int kGprs = 32;
constexpr int kIndexSpace = 64;

// arch indices used here
constexpr int kIdxPc = 0;
constexpr int kIdxMode = 32;
constexpr int kIdxStep = 33;
constexpr int kIdxMstatus = 34;
constexpr int kIdxDcsr = 55;

// reset image values from the architectural state table
constexpr uint64_t kResetMode = 3;  // machine privilege
constexpr uint64_t kResetMstatus = 0x0000000200000000ull;
constexpr uint64_t kResetDcsr = 0x40000003ull;

constexpr int kSerialBits = 8;
constexpr int kUndoPosBits = 9;
constexpr int kReplayPosBits = 7;
constexpr int kValidateDelay = 4;

// tap word k carries arch index 0 for k = 0 and 31 + k otherwise
inline int tap_word_index(int word) { return word == 0 ? kIdxPc : 31 + word; }

// (72,64) Hsiao code with the arch index folded in. Data columns are the
// weight-3 bytes in ascending order, then 0x1f rotated left by 0..7. Index
// columns are every second weight-4 byte with bit 7 set, in ascending order.
class Secded {
 public:
  Secded() {
    int count = 0;
    for (unsigned value = 0; value < 256 && count < 56; ++value)
      if (__builtin_popcount(value) == 3) data_col_[count++] = static_cast<uint8_t>(value);
    unsigned pattern = 0x1f;
    for (int k = 0; k < 8; ++k) {
      data_col_[56 + k] = static_cast<uint8_t>(pattern);
      pattern = ((pattern << 1) | (pattern >> 7)) & 0xff;
    }
    count = 0;
    int seen = 0;
    for (unsigned value = 128; value < 256 && count < 6; ++value) {
      if (__builtin_popcount(value) != 4) continue;
      if (seen++ % 2 == 0) index_col_[count++] = static_cast<uint8_t>(value);
    }
  }

  uint8_t check(uint64_t data, unsigned index) const {
    uint8_t result = 0;
    for (int i = 0; i < 64; ++i)
      if ((data >> i) & 1) result ^= data_col_[i];
    for (int j = 0; j < 6; ++j)
      if ((index >> j) & 1) result ^= index_col_[j];
    return result;
  }

  enum Outcome { kClean, kCorrected, kUncorrectable };

  Outcome decode(uint64_t data, uint8_t check_bits, unsigned index, uint64_t *out) const {
    const uint8_t syndrome = check_bits ^ check(data, index);
    *out = data;
    if (syndrome == 0) return kClean;
    for (int i = 0; i < 64; ++i) {
      if (syndrome == data_col_[i]) {
        *out = data ^ (1ull << i);
        return kCorrected;
      }
    }
    if (__builtin_popcount(syndrome) == 1) return kCorrected;
    return kUncorrectable;
  }

 private:
  std::array<uint8_t, 64> data_col_{};
  std::array<uint8_t, 6> index_col_{};
};

// one cycle of inputs, as driven on the engine's ports
struct Inputs {
  bool active = true;
  uint32_t interval = 1024;
  uint32_t boot_addr = 0x80000000u;
  bool alarm = false;
  bool gate_req = false;
  bool undo_high = false;
  bool replay_high = false;
  bool horizon_req = false;
  bool core_hold = false;
  bool tap_valid = false;
  std::array<uint64_t, kTapWords> tap{};
  bool gate_wait = false;
  bool vfy_valid = false;
  bool vfy_trap = false;
  int vfy_rd = 0;
  bool vfy_rd_we = false;
  uint64_t vfy_rd_data = 0;
  uint32_t undo_head = 0;
  uint32_t replay_vpos = 0;
  bool rb_start = false;
  bool rb_restore_done = false;
  int rst_index = 0;
};

struct Outputs {
  bool core_req = false;
  bool valid = false;
  uint64_t valid_step = 0;
  uint32_t valid_undo = 0;
  uint32_t valid_replay = 0;
  bool gate_done = false;
  uint32_t gate_tag = 0;
  uint64_t target_step = 0;
  uint32_t target_serial = 0;
  uint32_t target_undo = 0;
  uint32_t target_replay = 0;
  bool stat_valid = false;
  bool stat_hold = false;
  // the codeword that rst_code shows in the next cycle
  uint64_t restore_data = 0;
  uint8_t restore_check = 0;
};

struct Checkpoint {
  std::array<uint64_t, kArchWords> word{};
  bool reset_image = false;
  uint64_t step = 0;
  uint32_t serial = 0;
  uint32_t undo = 0;
  uint32_t replay = 0;
};

// Cycle model of the checkpoint engine, written from the recovery chapter of
// the specification. It keeps the newest validated checkpoint as a whole and
// the verified register file, and follows one outstanding request at a time.
class Model {
 public:
  enum Phase { kIdle, kRequested, kAwaiting };

  // event counts that the tests use as coverage
  struct Counts {
    uint64_t requests = 0;
    uint64_t taps = 0;
    uint64_t reuses = 0;
    uint64_t validations = 0;
    uint64_t dropped = 0;
    uint64_t held_sent = 0;
    uint64_t merged = 0;
    uint64_t gate_done = 0;
    uint64_t gate_reuse = 0;
    uint64_t rollbacks = 0;
    uint64_t reverts = 0;
    std::array<uint64_t, kValidateDelay + 1> alarm_at{};
  };

  Model() { reset(); }

  void reset() {
    newest_ = Checkpoint();
    newest_.reset_image = true;
    newest_.word[kIdxMode] = kResetMode;
    newest_.word[kIdxMstatus] = kResetMstatus;
    newest_.word[kIdxDcsr] = kResetDcsr;
    gpr_current_.fill(0);
    phase_ = kIdle;
    held_ = false;
    rollback_ = false;
    last_serial_ = 0;
    gate_ = kGateNone;
    gate_reuse_next_ = false;
    retired_ = 0;
    interval_raised_ = false;
    undo_level_ = false;
    replay_level_ = false;
    cycle_ = 0;
  }

  const Checkpoint &newest() const { return newest_; }
  Phase phase() const { return phase_; }
  bool rollback() const { return rollback_; }
  uint64_t tap_cycle() const { return tap_cycle_; }
  const Counts &counts() const { return counts_; }

  uint64_t restore_word(int index, uint32_t boot_addr) const {
    if (index == kIdxPc && newest_.reset_image) return boot_addr;
    return index < kArchWords ? newest_.word[index] : 0;
  }

  // outputs of this cycle, and the state for the next
  Outputs step(const Inputs &in) {
    Outputs out;
    const bool active = in.active;

    // restore read, registered in the engine
    if (in.rst_index < kArchWords) {
      out.restore_data = restore_word(in.rst_index, in.boot_addr);
      out.restore_check = secded_.check(out.restore_data, in.rst_index);
    }

    out.target_step = newest_.step;
    out.target_serial = newest_.serial;
    out.target_undo = newest_.undo;
    out.target_replay = newest_.replay;
    out.stat_hold = active && (in.core_hold || in.gate_wait);

    // an alarm up to b+4 leaves the tap invalid
    const bool validating = phase_ == kAwaiting && cycle_ == tap_cycle_ + kValidateDelay &&
                            !in.alarm && !in.rb_start;
    if (phase_ == kAwaiting && (in.alarm || in.rb_start)) {
      const uint64_t age = cycle_ - tap_cycle_;
      if (age <= kValidateDelay) counts_.alarm_at[age]++;
    }

    // causes of this cycle
    const bool gate_req = active && in.gate_req && !rollback_ && !in.rb_start;
    bool cause = false;
    if (active && !in.rb_start) {
      cause = gate_req || (in.undo_high && !undo_level_) || (in.replay_high && !replay_level_) ||
              in.horizon_req || (retired_ >= interval_ && !interval_raised_);
    }
    if (active && retired_ >= interval_ && !interval_raised_) interval_raised_ = true;

    // request pulse
    const bool want = held_ || cause;
    const bool may_send = !in.rb_start && !rollback_ && phase_ != kRequested &&
                          (phase_ != kAwaiting || validating);
    out.core_req = want && may_send;
    if (out.core_req) {
      counts_.requests++;
      if (held_ && phase_ == kAwaiting) counts_.held_sent++;
    } else if (cause && phase_ == kRequested) {
      counts_.merged++;
    }
    const bool held_next = want && !out.core_req && phase_ != kRequested && !in.rb_start;

    // the gate request waits for the boundary that the pulse brings
    if (gate_req && gate_ == kGateNone) gate_ = kGateBoundary;

    // verified register writes, the view follows them at once
    if (in.vfy_valid && !in.vfy_trap && in.vfy_rd_we && in.vfy_rd != 0)
      gpr_current_[in.vfy_rd] = in.vfy_rd_data;

    // validation
    if (validating) {
      out.valid = true;
      out.stat_valid = true;
      out.valid_step = pending_.step;
      out.valid_undo = pending_.undo;
      out.valid_replay = in.replay_vpos;
      pending_.replay = in.replay_vpos;
      for (int r = 1; r < kGprs; ++r) pending_.word[r] = gpr_current_[r];
      newest_ = pending_;
      counts_.validations++;
      if (gate_ == kGateValidation) {
        out.gate_done = true;
        out.gate_tag = pending_.serial;
        gate_ = kGateNone;
        counts_.gate_done++;
      }
      phase_ = kIdle;
    } else if (phase_ == kAwaiting && (in.alarm || in.rb_start)) {
      counts_.dropped++;
      phase_ = kIdle;
      if (gate_ == kGateValidation) gate_ = kGateNone;
    }

    // answer after a reuse
    if (gate_reuse_next_ && !in.rb_start) {
      out.gate_done = true;
      out.gate_tag = newest_.serial;
      counts_.gate_done++;
      counts_.gate_reuse++;
    }
    gate_reuse_next_ = false;

    // boundary
    if (in.tap_valid && phase_ == kRequested && in.rb_start) counts_.alarm_at[0]++;
    if (in.tap_valid && phase_ == kRequested && !in.rb_start) {
      counts_.taps++;
      const uint64_t tap_step = in.tap[kIdxStep - 31];
      if (tap_step == newest_.step) {
        counts_.reuses++;
        if (gate_ == kGateBoundary) gate_reuse_next_ = true;
        if (gate_ == kGateBoundary) gate_ = kGateNone;
        phase_ = kIdle;
      } else {
        last_serial_ = (last_serial_ + 1) & ((1u << kSerialBits) - 1);
        if (in.alarm) {
          counts_.dropped++;
          counts_.alarm_at[0]++;
          if (gate_ == kGateBoundary) gate_ = kGateNone;
          phase_ = kIdle;
        } else {
          pending_ = Checkpoint();
          pending_.word[kIdxPc] = in.tap[0];
          for (int k = 1; k < kTapWords; ++k) pending_.word[tap_word_index(k)] = in.tap[k];
          pending_.step = tap_step;
          pending_.serial = last_serial_;
          pending_.undo = in.undo_head;
          tap_cycle_ = cycle_;
          phase_ = kAwaiting;
          if (gate_ == kGateBoundary) gate_ = kGateValidation;
        }
      }
    }
    if (out.core_req) phase_ = kRequested;
    held_ = held_next;

    // interval count, restarted by a validation or a rollback
    if (validating || in.rb_start) {
      retired_ = 0;
      interval_raised_ = false;
    } else if (in.vfy_valid && !in.vfy_trap) {
      retired_++;
    }
    interval_ = in.interval;

    // rollback
    if (in.rb_start) {
      counts_.rollbacks++;
      rollback_ = true;
      phase_ = kIdle;
      held_ = false;
      gate_ = kGateNone;
    } else if (in.rb_restore_done) {
      rollback_ = false;
    }
    if (in.rb_restore_done) {
      counts_.reverts++;
      for (int r = 1; r < kGprs; ++r) gpr_current_[r] = newest_.word[r];
    }

    undo_level_ = in.undo_high;
    replay_level_ = in.replay_high;
    if (!active) {
      out.gate_done = in.gate_req;
      out.gate_tag = newest_.serial;
    }
    cycle_++;
    return out;
  }

  const Secded &secded() const { return secded_; }

 private:
  enum Gate { kGateNone, kGateBoundary, kGateValidation };

  Secded secded_;
  Checkpoint newest_;
  Checkpoint pending_;
  std::array<uint64_t, kGprs> gpr_current_{};
  Phase phase_ = kIdle;
  bool held_ = false;
  bool rollback_ = false;
  uint32_t last_serial_ = 0;
  Gate gate_ = kGateNone;
  bool gate_reuse_next_ = false;
  uint64_t tap_cycle_ = 0;
  uint64_t retired_ = 0;
  uint32_t interval_ = 1024;
  bool interval_raised_ = false;
  bool undo_level_ = false;
  bool replay_level_ = false;
  uint64_t cycle_ = 0;
  Counts counts_;
};

}  // namespace ckpt
