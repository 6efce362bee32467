#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <initializer_list>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "Vcw_ckpt.h"
#include "ckpt_model.h"
#include "verilated.h"

namespace {

using ckpt::kArchWords;
using ckpt::kGprs;
using ckpt::kIdxMode;
using ckpt::kIndexSpace;
using ckpt::kTapWords;

constexpr uint32_t kUndoPosMask = (1u << ckpt::kUndoPosBits) - 1;
constexpr uint32_t kReplayPosMask = (1u << ckpt::kReplayPosBits) - 1;
constexpr int kFreezeMax = 8;
constexpr int kCompareDelay = 4;

using ArchState = std::array<uint64_t, kArchWords>;

struct Knobs {
  bool active = true;
  uint32_t interval = 256;
  double retire = 0.6;
  double trap = 0.04;
  double write = 0.7;
  double csr = 0.3;
  double store = 0.3;
  double record = 0.08;
  double device = 0.0;
  double device_fault = 0.1;
  double device_after_valid = 0.0;
  double device_after_tap = 0.0;
  int device_latency = 6;
  uint32_t undo_mark = 254;
  uint32_t replay_mark = 62;
  double alarm = 0.0;
  bool alarm_in_tap = false;
  double horizon = 0.0;
  bool resume_horizon = true;
  double alarm_after_reuse = 0.0;
  double reset = 0.0;
  int max_drain = 3;
};

// one retirement or trap entry of the stimulus core
struct Event {
  bool valid = false;
  bool trap = false;
  int rd = 0;
  bool rd_we = false;
  uint64_t rd_data = 0;
  bool recordable = false;
};

class Bench {
 public:
  Bench(const Knobs &knobs, uint64_t seed) : knobs_(knobs), random_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vcw_ckpt(context_.get()));
    reset_core();
    apply_reset(3);
  }

  int failures() const { return failures_; }
  const ckpt::Model &model() const { return model_; }
  uint64_t restores_checked() const { return restores_checked_; }
  uint64_t resets() const { return resets_; }
  uint64_t escalations() const { return escalations_; }
  uint64_t reuse_alarms() const { return reuse_alarms_; }
  uint64_t split_answers() const { return split_answers_; }
  uint64_t max_freeze() const { return max_freeze_; }
  uint64_t hold_cycles() const { return hold_cycles_; }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && failures_ < kFailLimit; ++i) cycle();
  }

  // a rollback started from the test itself, alarm in this cycle
  void schedule_alarm(uint64_t delay) { alarm_at_ = cycle_ + delay; }

  // Alarm at the given offset from the next tap that copies a checkpoint. An
  // escalated alarm starts no rollback, and a functional reset ends the test
  // round instead.
  void schedule_alarm_in_tap(int offset, bool escalate) {
    tap_alarm_offset_ = offset;
    tap_alarm_escalate_ = escalate;
  }

  bool rollback_idle() const { return rb_phase_ == kRbNone && !halted_; }

 private:
  static constexpr int kFailLimit = 20;

  enum Freeze { kRun, kFreeze, kTap };
  enum Device { kDevNone, kDevPresent, kDevCommitted };
  enum RbPhase { kRbNone, kRbSweep, kRbDone, kRbResume };

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(random_) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(random_); }
  uint64_t word() { return random_(); }

  void fail(const std::string &what) {
    if (failures_ < kFailLimit) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    failures_++;
  }

  template <typename T>
  void expect(const char *name, T got, T want) {
    if (got == want) return;
    char text[256];
    std::snprintf(text, sizeof text, "%s is 0x%llx, model 0x%llx", name, (unsigned long long)got,
                  (unsigned long long)want);
    fail(text);
  }

  // reset image of the architectural state
  ArchState reset_image() const {
    ArchState state{};
    state[ckpt::kIdxPc] = boot_addr_;
    state[ckpt::kIdxMode] = ckpt::kResetMode;
    state[ckpt::kIdxMstatus] = ckpt::kResetMstatus;
    state[ckpt::kIdxDcsr] = ckpt::kResetDcsr;
    return state;
  }

  void reset_core() {
    arch_ = reset_image();
    freeze_ = kRun;
    drain_ = 0;
    freeze_length_ = 0;
    halted_ = false;
    device_ = kDevNone;
    device_ok_ = false;
    gate_req_next_ = false;
    device_next_ = false;
    for (auto &slot : pipe_) slot = Event();
    undo_head_ = undo_freed_ = 0;
    replay_reserved_ = replay_vpos_ = replay_freed_ = 0;
    snapshots_.clear();
    snapshots_[0] = arch_;
    rb_phase_ = kRbNone;
    alarm_left_ = 0;
    flush_at_ = 0;
    horizon_at_ = 0;
    expect_restore_ = false;
  }

  void apply_reset(int cycles) {
    top_->rst_n = 0;
    top_->clk = 0;
    drive_idle();
    top_->eval();
    for (int i = 0; i < cycles; ++i) {
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
      top_->eval();
    }
    top_->rst_n = 1;
    top_->eval();
    model_.reset();
    resets_++;
  }

  void drive_idle() {
    top_->cfg_active = knobs_.active;
    top_->cfg_interval = knobs_.interval;
    top_->cfg_boot_addr = boot_addr_;
    top_->alarm = 0;
    top_->gate_ckpt_req = 0;
    top_->undo_high = 0;
    top_->replay_high = 0;
    top_->horizon_req = 0;
    top_->core_hold = 0;
    top_->core_tap_valid = 0;
    for (int k = 0; k < 2 * kTapWords; ++k) top_->core_tap_data[k] = 0;
    top_->gate_ckpt_wait = 0;
    top_->vfy_valid = 0;
    top_->vfy_trap = 0;
    top_->vfy_rd = 0;
    top_->vfy_rd_we = 0;
    top_->vfy_rd_data = 0;
    top_->undo_head = 0;
    top_->replay_vpos = 0;
    top_->rb_start = 0;
    top_->rb_restore_done = 0;
    top_->rst_index = 0;
    top_->vfy_late = 0;
    top_->fwd_tap = 0;
    top_->fwd_validate = 0;
    top_->fwd_drop = 0;
    top_->donor_tap_valid = 0;
    for (int k = 0; k < 2 * kTapWords; ++k) top_->donor_tap_data[k] = 0;
    top_->donor_ret_valid = 0;
    top_->donor_ret_rd = 0;
    top_->donor_ret_rd_we = 0;
    top_->donor_ret_rd_data = 0;
    top_->fwd_undo = 0;
  }

  // architectural effect of one event
  Event make_event(bool trap) {
    Event event;
    event.valid = true;
    event.trap = trap;
    if (!trap && chance(knobs_.write)) {
      event.rd = pick(1, kGprs - 1);
      event.rd_we = true;
      event.rd_data = word();
      arch_[event.rd] = event.rd_data;
    }
    if (chance(knobs_.csr)) {
      const int index = pick(ckpt::kIdxMode, kArchWords - 1);
      if (index != ckpt::kIdxStep) arch_[index] = word();
    }
    arch_[ckpt::kIdxPc] = trap ? (word() & ~3ull) : arch_[ckpt::kIdxPc] + 4;
    arch_[ckpt::kIdxStep]++;
    if (!trap && chance(knobs_.store)) undo_head_ = (undo_head_ + 1) & kUndoPosMask;
    event.recordable = chance(knobs_.record);
    if (event.recordable) replay_reserved_ = (replay_reserved_ + 1) & kReplayPosMask;
    return event;
  }

  void check_restore() {
    if (!expect_restore_) return;
    uint64_t data = 0;
    uint8_t check = 0;
    for (int i = 0; i < 2; ++i) data |= static_cast<uint64_t>(top_->rst_code[i]) << (32 * i);
    check = static_cast<uint8_t>(top_->rst_code[2] & 0xff);
    expect("rst_code data", data, restore_data_);
    expect("rst_code check", static_cast<uint64_t>(check), static_cast<uint64_t>(restore_check_));
    if (restore_index_ >= kArchWords) return;

    // own decode at the right index and at a wrong one
    uint64_t decoded = 0;
    const auto outcome = model_.secded().decode(data, check, restore_index_, &decoded);
    if (outcome != ckpt::Secded::kClean) fail("restore codeword does not decode clean");
    uint64_t ignored = 0;
    const int wrong = restore_index_ ^ (1 << pick(0, 5));
    if (model_.secded().decode(data, check, wrong, &ignored) != ckpt::Secded::kUncorrectable)
      fail("restore codeword at a wrong index is not uncorrectable");

    // during a rollback the target must also equal the stimulus core's own record
    if (restore_from_sweep_) {
      auto found = snapshots_.find(restore_step_);
      if (found == snapshots_.end()) {
        fail("no record of the core state at the target step");
      } else if (found->second[restore_index_] != decoded) {
        char text[160];
        std::snprintf(text, sizeof text, "restore index %d is 0x%llx, core state at the boundary 0x%llx",
                      restore_index_, (unsigned long long)decoded,
                      (unsigned long long)found->second[restore_index_]);
        fail(text);
      }
      restores_checked_++;
    }
  }

  void cycle() {
    // functional reset in mid-traffic, then a device request in the first cycle after it
    if ((knobs_.reset > 0 && chance(knobs_.reset)) || safe_reset_at_ == cycle_) {
      reset_core();
      apply_reset(pick(1, 3));
      gate_req_next_ = true;
      device_ = kDevPresent;
      device_presented_ = cycle_ - 1;
    }

    ckpt::Inputs in;
    in.active = knobs_.active;
    in.interval = knobs_.interval;
    in.boot_addr = boot_addr_;

    // alarm and rollback start
    const bool tapping = freeze_ == kTap;
    if (tapping && tap_alarm_offset_ >= 0 && arch_[ckpt::kIdxStep] != model_.newest().step &&
        rb_phase_ == kRbNone && !halted_) {
      alarm_at_ = cycle_ + tap_alarm_offset_;
      escalate_ = tap_alarm_escalate_;
      tap_alarm_offset_ = -1;
    }
    // alarm in the cycle in which a reuse would answer the gate
    if (tapping && arch_[ckpt::kIdxStep] == model_.newest().step && device_ == kDevPresent &&
        rb_phase_ == kRbNone && !halted_ && chance(knobs_.alarm_after_reuse)) {
      alarm_at_ = cycle_ + 1;
      escalate_ = false;
      reuse_alarms_++;
    }
    if (knobs_.alarm > 0 && rb_phase_ == kRbNone && !halted_ && chance(knobs_.alarm)) alarm_at_ = cycle_;
    if (alarm_at_ == cycle_ && rb_phase_ == kRbNone && !halted_ && escalate_) {
      alarm_left_ = pick(1, 3);
      halted_ = true;
      escalate_ = false;
      for (auto &slot : pipe_) slot = Event();
      safe_reset_at_ = cycle_ + 40;
      escalations_++;
    } else if (alarm_at_ == cycle_ && rb_phase_ == kRbNone && !halted_) {
      in.rb_start = true;
      alarm_left_ = pick(1, 3);
      halted_ = true;
      flush_at_ = cycle_ + pick(1, 3);
      for (auto &slot : pipe_) slot = Event();
      replay_reserved_ = replay_vpos_;
      rb_phase_ = kRbSweep;
      sweep_index_ = 0;
      sweep_start_ = cycle_ + 1;
    }
    if (alarm_left_ > 0) {
      in.alarm = true;
      alarm_left_--;
    }
    if (flush_at_ == cycle_ && halted_) {
      freeze_ = kRun;
      drain_ = 0;
      device_ = kDevNone;
      device_ok_ = false;
    }

    // retirement
    Event event;
    const bool may_retire = !halted_ && freeze_ != kTap && (freeze_ == kRun || drain_ > 0);
    if (may_retire && device_ == kDevCommitted && cycle_ >= device_done_at_ && freeze_ == kRun) {
      event = make_event(chance(knobs_.device_fault));
      device_ = kDevNone;
    } else if (may_retire && device_ == kDevNone && !device_next_ && chance(knobs_.retire)) {
      event = make_event(chance(knobs_.trap));
    }

    // device access presented, the gate requests a checkpoint one cycle later
    in.gate_req = gate_req_next_;
    gate_req_next_ = false;
    // a core that is halted but not yet flushed can still present an access, which the gate drops
    const bool flushing = halted_ && rb_phase_ == kRbSweep && cycle_ < flush_at_;
    if ((!halted_ || flushing) && freeze_ == kRun && device_ == kDevNone && !event.valid &&
        (device_next_ || chance(knobs_.device) || (flushing && chance(0.3)))) {
      device_ = kDevPresent;
      device_presented_ = cycle_;
      device_ok_ = false;
      device_next_ = false;
      gate_req_next_ = true;
    }
    in.gate_wait = device_ == kDevPresent && cycle_ >= device_presented_ + kCompareDelay && !device_ok_;

    // freeze and tap
    in.core_hold = freeze_ != kRun;
    in.tap_valid = freeze_ == kTap;
    if (in.tap_valid) {
      in.tap[0] = arch_[ckpt::kIdxPc];
      for (int k = 1; k < kTapWords; ++k) in.tap[k] = arch_[ckpt::tap_word_index(k)];
      snapshots_[arch_[ckpt::kIdxStep]] = arch_;
      if (knobs_.device_after_tap > 0 && chance(knobs_.device_after_tap)) device_next_ = true;
    }

    // verified stream
    Event &slot = pipe_[cycle_ % kCompareDelay];
    const Event verified = slot;
    slot = event;
    in.vfy_valid = verified.valid;
    in.vfy_trap = verified.trap;
    in.vfy_rd = verified.rd;
    in.vfy_rd_we = verified.rd_we;
    in.vfy_rd_data = verified.rd_data;
    if (verified.valid && verified.recordable) replay_vpos_ = (replay_vpos_ + 1) & kReplayPosMask;

    // logs
    in.undo_head = undo_head_;
    in.replay_vpos = replay_vpos_;
    in.undo_high = ((undo_head_ - undo_freed_) & kUndoPosMask) >= knobs_.undo_mark;
    in.replay_high = ((replay_reserved_ - replay_freed_) & kReplayPosMask) >= knobs_.replay_mark;

    // past-horizon cause
    if (horizon_at_ == cycle_ || (knobs_.horizon > 0 && chance(knobs_.horizon))) in.horizon_req = true;

    // rollback: read every index, then restore and resume
    restore_in_rollback_ = false;
    if (rb_phase_ == kRbSweep && cycle_ >= sweep_start_) {
      in.rst_index = sweep_index_++;
      restore_in_rollback_ = true;
      if (sweep_index_ == kIndexSpace) {
        rb_phase_ = kRbDone;
        phase_at_ = cycle_ + pick(1, 4);
      }
    } else if (rb_phase_ == kRbDone && cycle_ >= phase_at_) {
      in.rb_restore_done = true;
      restore_core();
      rb_phase_ = kRbResume;
      phase_at_ = cycle_ + pick(1, 4);
    } else {
      in.rst_index = pick(0, kIndexSpace - 1);
    }
    if (rb_phase_ == kRbResume && cycle_ >= phase_at_) resume();

    drive(in);
    top_->eval();

    // compare with the model
    const ckpt::Outputs want = model_.step(in);
    compare(want);
    check_restore();
    expect_restore_ = true;
    restore_data_ = want.restore_data;
    restore_check_ = want.restore_check;
    restore_index_ = in.rst_index;
    restore_from_sweep_ = restore_in_rollback_;
    restore_step_ = want.target_step;

    // stimulus reacts to the outputs
    const bool request = top_->core_ckpt_req;
    if (request && (rb_phase_ == kRbSweep || rb_phase_ == kRbDone)) fail("checkpoint request before the restore");
    if (top_->gate_ckpt_done && device_ == kDevPresent) device_ok_ = true;
    if (!knobs_.active && top_->gate_ckpt_done) split_answers_++;
    if (device_ == kDevPresent && device_ok_ && cycle_ >= device_presented_ + kCompareDelay) {
      device_ = kDevCommitted;
      device_done_at_ = cycle_ + pick(1, knobs_.device_latency);
    }
    if (top_->valid_pulse) {
      undo_freed_ = top_->valid_undo;
      replay_freed_ = top_->valid_replay;
      if (knobs_.device_after_valid > 0 && chance(knobs_.device_after_valid)) device_next_ = true;
      const auto found = snapshots_.find(top_->valid_step);
      if (found == snapshots_.end()) fail("validated step was never tapped");
    }
    if (in.core_hold) hold_cycles_++;

    switch (freeze_) {
      case kRun:
        if (request) {
          freeze_ = kFreeze;
          drain_ = device_ != kDevNone ? 0 : pick(0, knobs_.max_drain);
          freeze_length_ = 0;
        }
        break;
      case kFreeze:
        freeze_length_++;
        if (drain_ > 0) {
          drain_--;
        } else {
          freeze_ = kTap;
        }
        break;
      case kTap:
        freeze_length_++;
        if (freeze_length_ > max_freeze_) max_freeze_ = freeze_length_;
        if (freeze_length_ > kFreezeMax) fail("freeze longer than 8 cycles");
        freeze_ = request ? kFreeze : kRun;
        if (request) {
          drain_ = device_ != kDevNone ? 0 : pick(0, knobs_.max_drain);
          freeze_length_ = 0;
        }
        break;
    }

    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  // the stimulus core takes the state of the target from its own record
  void restore_core() {
    auto found = snapshots_.find(model_.newest().step);
    if (found == snapshots_.end()) {
      fail("resume without a record of the target");
      arch_ = reset_image();
    } else {
      arch_ = found->second;
    }
    for (int index = 0; index < kArchWords; ++index) {
      if (index == ckpt::kIdxPc && model_.newest().reset_image) continue;
      if (model_.newest().word[index] != arch_[index]) {
        fail("model checkpoint differs from the core state at its boundary");
        break;
      }
    }
    undo_head_ = model_.newest().undo;
    replay_vpos_ = model_.newest().replay;
    replay_reserved_ = replay_vpos_;
  }

  void resume() {
    halted_ = false;
    rb_phase_ = kRbNone;
    if (knobs_.resume_horizon) horizon_at_ = cycle_ + pick(0, 20);
  }

  void drive(const ckpt::Inputs &in) {
    top_->cfg_active = in.active;
    top_->cfg_interval = in.interval;
    top_->cfg_boot_addr = in.boot_addr;
    top_->alarm = in.alarm;
    top_->gate_ckpt_req = in.gate_req;
    top_->undo_high = in.undo_high;
    top_->replay_high = in.replay_high;
    top_->horizon_req = in.horizon_req;
    top_->core_hold = in.core_hold;
    top_->core_tap_valid = in.tap_valid;
    for (int k = 0; k < kTapWords; ++k) {
      const uint64_t value = in.tap_valid ? in.tap[k] : 0;
      top_->core_tap_data[2 * k] = static_cast<uint32_t>(value);
      top_->core_tap_data[2 * k + 1] = static_cast<uint32_t>(value >> 32);
    }
    top_->gate_ckpt_wait = in.gate_wait;
    top_->vfy_valid = in.vfy_valid;
    top_->vfy_trap = in.vfy_trap;
    top_->vfy_rd = in.vfy_rd;
    top_->vfy_rd_we = in.vfy_rd_we;
    top_->vfy_rd_data = in.vfy_rd_data;
    top_->undo_head = in.undo_head;
    top_->replay_vpos = in.replay_vpos;
    top_->rb_start = in.rb_start;
    top_->rb_restore_done = in.rb_restore_done;
    top_->rst_index = in.rst_index;
  }

  void compare(const ckpt::Outputs &want) {
    expect("core_ckpt_req", static_cast<bool>(top_->core_ckpt_req), want.core_req);
    expect("valid_pulse", static_cast<bool>(top_->valid_pulse), want.valid);
    expect("stat_ckpt_valid", static_cast<bool>(top_->stat_ckpt_valid), want.stat_valid);
    expect("stat_ckpt_hold", static_cast<bool>(top_->stat_ckpt_hold), want.stat_hold);
    expect("gate_ckpt_done", static_cast<bool>(top_->gate_ckpt_done), want.gate_done);
    if (want.valid) {
      expect("valid_step", static_cast<uint64_t>(top_->valid_step), want.valid_step);
      expect("valid_undo", static_cast<uint32_t>(top_->valid_undo), want.valid_undo);
      expect("valid_replay", static_cast<uint32_t>(top_->valid_replay), want.valid_replay);
    }
    if (want.gate_done) expect("gate_ckpt_tag", static_cast<uint32_t>(top_->gate_ckpt_tag), want.gate_tag);
    expect("target_step", static_cast<uint64_t>(top_->target_step), want.target_step);
    expect("target_serial", static_cast<uint32_t>(top_->target_serial), want.target_serial);
    expect("target_undo", static_cast<uint32_t>(top_->target_undo), want.target_undo);
    expect("target_replay", static_cast<uint32_t>(top_->target_replay), want.target_replay);
  }

  Knobs knobs_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcw_ckpt> top_;
  ckpt::Model model_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  uint32_t boot_addr_ = 0x80000100u;

  // stimulus core
  ArchState arch_{};
  Freeze freeze_ = kRun;
  int drain_ = 0;
  uint64_t freeze_length_ = 0;
  bool halted_ = false;
  Device device_ = kDevNone;
  bool device_ok_ = false;
  bool device_next_ = false;
  bool gate_req_next_ = false;
  uint64_t device_presented_ = 0;
  uint64_t device_done_at_ = 0;
  std::array<Event, kCompareDelay> pipe_{};
  std::map<uint64_t, ArchState> snapshots_;

  // logs
  uint32_t undo_head_ = 0;
  uint32_t undo_freed_ = 0;
  uint32_t replay_reserved_ = 0;
  uint32_t replay_vpos_ = 0;
  uint32_t replay_freed_ = 0;

  // rollback
  RbPhase rb_phase_ = kRbNone;
  uint64_t alarm_at_ = ~0ull;
  int tap_alarm_offset_ = -1;
  bool tap_alarm_escalate_ = false;
  bool escalate_ = false;
  uint64_t safe_reset_at_ = ~0ull;
  uint64_t escalations_ = 0;
  uint64_t reuse_alarms_ = 0;
  int alarm_left_ = 0;
  uint64_t flush_at_ = 0;
  uint64_t horizon_at_ = 0;
  uint64_t sweep_start_ = 0;
  int sweep_index_ = 0;
  uint64_t phase_at_ = 0;

  // restore read of the previous cycle
  bool expect_restore_ = false;
  bool restore_in_rollback_ = false;
  bool restore_from_sweep_ = false;
  uint64_t restore_data_ = 0;
  uint8_t restore_check_ = 0;
  int restore_index_ = 0;
  uint64_t restore_step_ = 0;

  uint64_t restores_checked_ = 0;
  uint64_t resets_ = 0;
  uint64_t split_answers_ = 0;
  uint64_t max_freeze_ = 0;
  uint64_t hold_cycles_ = 0;
};

struct Coverage {
  const char *name;
  uint64_t value;
  uint64_t minimum;
};

int report(const char *test, uint64_t seed, const Bench &bench, std::initializer_list<Coverage> needs) {
  const auto &counts = bench.model().counts();
  int status = bench.failures() ? 1 : 0;
  for (const auto &need : needs) {
    if (need.value < need.minimum) {
      std::printf("ERROR %s: %s is %llu, needs at least %llu\n", test, need.name,
                  (unsigned long long)need.value, (unsigned long long)need.minimum);
      status = 1;
    }
  }
  std::printf("%s %s seed %llu: taps %llu reuses %llu validations %llu dropped %llu held %llu merged %llu "
              "gate %llu (reuse %llu) rollbacks %llu restores %llu longest freeze %llu\n",
              status ? "FAIL" : "PASS", test, (unsigned long long)seed, (unsigned long long)counts.taps,
              (unsigned long long)counts.reuses, (unsigned long long)counts.validations,
              (unsigned long long)counts.dropped, (unsigned long long)counts.held_sent,
              (unsigned long long)counts.merged, (unsigned long long)counts.gate_done,
              (unsigned long long)counts.gate_reuse, (unsigned long long)counts.rollbacks,
              (unsigned long long)bench.restores_checked(), (unsigned long long)bench.max_freeze());
  return status;
}


// Forward recovery point from the donor. Verified writes, a rollback start, writes of the stream
// kept after a third-core alarm, then the donor's tap and retirement three cycles after the start.
// The restore read must give the donor's PC and CSR words and the shadow's current view with the
// donor's write, and after the validation the same words as the newest checkpoint. A reused
// checkpoint and a dropped point read as the checkpoint before the sequence.
int test_forward(uint64_t seed) {
  enum Variant { kCopy, kReuse, kDrop };
  std::mt19937_64 rng(seed);
  int errors = 0;
  auto context = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vcw_ckpt>(context.get());
  auto tick = [&]() {
    top->eval();
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
  };
  auto fail = [&](const char *what, int variant, uint64_t got, uint64_t want) {
    if (errors < 20) {
      std::printf("ERROR variant %d: %s %llx expected %llx\n", variant, what, (unsigned long long)got,
                  (unsigned long long)want);
    }
    errors++;
  };
  auto idle = [&]() {
    top->cfg_active = 1;
    top->cfg_interval = 4096;
    top->cfg_boot_addr = 0x80000000u;
    top->alarm = 0;
    top->gate_ckpt_req = 0;
    top->undo_high = 0;
    top->replay_high = 0;
    top->horizon_req = 0;
    top->core_hold = 0;
    top->core_tap_valid = 0;
    for (int k = 0; k < 2 * kTapWords; ++k) top->core_tap_data[k] = 0;
    top->gate_ckpt_wait = 0;
    top->vfy_valid = 0;
    top->vfy_trap = 0;
    top->vfy_late = 0;
    top->vfy_rd_we = 0;
    top->undo_head = 0;
    top->replay_vpos = 0;
    top->rb_start = 0;
    top->rb_restore_done = 0;
    top->rst_index = 0;
    top->fwd_tap = 0;
    top->fwd_validate = 0;
    top->fwd_drop = 0;
    top->donor_tap_valid = 0;
    top->donor_ret_valid = 0;
    top->donor_ret_rd_we = 0;
    top->fwd_undo = 0;
  };
  // restore read of every word, registered at the edge after its index
  auto sweep = [&]() {
    std::array<uint64_t, kArchWords> words{};
    for (int i = 0; i < kArchWords; ++i) {
      top->rst_index = i;
      tick();
      words[i] = uint64_t(top->rst_code[0]) | (uint64_t(top->rst_code[1]) << 32);
    }
    top->rst_index = 0;
    return words;
  };

  for (int variant = kCopy; variant <= kDrop; ++variant) {
    for (int round = 0; round < 20; ++round) {
      top->rst_n = 0;
      idle();
      top->eval();
      for (int i = 0; i < 3; ++i) tick();
      top->rst_n = 1;
      tick();
      std::array<uint64_t, kArchWords> before = sweep();
      uint32_t serial = top->target_serial;
      uint64_t target_step = top->target_step;
      uint32_t target_undo = top->target_undo;

      // verified writes, then the start, then the writes kept after a third-core alarm
      std::array<uint64_t, kGprs> gpr{};
      for (int i = 0; i < 30; ++i) {
        int rd = 1 + int(rng() % (kGprs - 1));
        uint64_t value = rng();
        bool late = i >= 27;
        if (i == 27) {
          top->rb_start = 1;
          tick();
          top->rb_start = 0;
        }
        top->vfy_valid = !late;
        top->vfy_late = late;
        top->vfy_rd = rd;
        top->vfy_rd_we = 1;
        top->vfy_rd_data = value;
        gpr[rd] = value;
        tick();
      }
      top->vfy_valid = 0;
      top->vfy_late = 0;
      top->vfy_rd_we = 0;
      if (top->valid_pulse || top->target_step != target_step) fail("validated by the stream", variant, 1, 0);

      // donor tap with its retirement, and a core tap in a later cycle
      uint64_t step = variant == kReuse ? target_step : target_step + 1 + (rng() % 1000);
      std::array<uint64_t, kTapWords> tap{};
      for (int k = 0; k < kTapWords; ++k) tap[k] = rng();
      tap[2] = step;
      for (int k = 0; k < kTapWords; ++k) {
        top->donor_tap_data[2 * k] = uint32_t(tap[k]);
        top->donor_tap_data[2 * k + 1] = uint32_t(tap[k] >> 32);
      }
      int donor_rd = 1 + int(rng() % (kGprs - 1));
      uint64_t donor_value = rng();
      uint32_t undo = variant == kReuse ? target_undo : uint32_t(rng() & kUndoPosMask);
      top->fwd_tap = 1;
      top->donor_tap_valid = 1;
      top->donor_ret_valid = variant != kReuse;
      top->donor_ret_rd = donor_rd;
      top->donor_ret_rd_we = 1;
      top->donor_ret_rd_data = donor_value;
      top->fwd_undo = undo;
      tick();
      top->fwd_tap = 0;
      top->donor_tap_valid = 0;
      top->donor_ret_valid = 0;
      top->donor_ret_rd_we = 0;
      if (variant != kReuse) gpr[donor_rd] = donor_value;
      top->core_tap_valid = 1;
      for (int k = 0; k < 2 * kTapWords; ++k) top->core_tap_data[k] = uint32_t(rng());
      tick();
      top->core_tap_valid = 0;

      std::array<uint64_t, kArchWords> point{};
      point[0] = tap[0];
      for (int i = 1; i < kGprs; ++i) point[i] = gpr[i];
      for (int k = 1; k < kTapWords; ++k) point[kIdxMode + k - 1] = tap[k];
      const std::array<uint64_t, kArchWords> &want = variant == kCopy ? point : before;
      std::array<uint64_t, kArchWords> read = sweep();
      if (variant != kDrop) {
        for (int i = 0; i < kArchWords; ++i) {
          if (read[i] != want[i]) fail("word before the validation", variant, read[i], want[i]);
        }
      }

      // validation, or a drop followed by the rollback's restore done
      if (variant == kDrop) {
        top->fwd_drop = 1;
        tick();
        top->fwd_drop = 0;
      }
      top->rb_restore_done = 1;
      top->fwd_validate = variant != kDrop;
      top->replay_vpos = 0x21;
      top->clk = 0;
      top->eval();
      bool validated = variant == kCopy;
      if (bool(top->valid_pulse) != validated) fail("valid_pulse", variant, top->valid_pulse, validated);
      if (top->stat_ckpt_valid) fail("CKPT_COUNT pulse", variant, 1, 0);
      if (validated && top->valid_undo != undo) fail("valid_undo", variant, top->valid_undo, undo);
      if (validated && top->valid_step != step) fail("valid_step", variant, top->valid_step, step);
      tick();
      top->rb_restore_done = 0;
      top->fwd_validate = 0;
      uint32_t want_serial = validated ? ((serial + 1) & 0xFF) : serial;
      if (top->target_serial != want_serial) fail("target_serial", variant, top->target_serial, want_serial);
      if (top->target_step != (validated ? step : target_step)) {
        fail("target_step", variant, top->target_step, validated ? step : target_step);
      }
      if (top->target_undo != (validated ? undo : target_undo)) {
        fail("target_undo", variant, top->target_undo, validated ? undo : target_undo);
      }
      read = sweep();
      for (int i = 0; i < kArchWords; ++i) {
        if (read[i] != want[i]) fail("word after the validation", variant, read[i], want[i]);
      }
    }
  }
  top->final();
  std::printf("forward: %d errors\n", errors);
  return errors ? 1 : 0;
}

int run_test(const std::string &test, uint64_t seed) {
  if (test == "forward") return test_forward(seed);
  Knobs knobs;

  if (test == "interval") {
    knobs.interval = 256;
    Bench bench(knobs, seed);
    bench.run(20000);
    const auto &c = bench.model().counts();
    return report("interval", seed, bench, {{"validations", c.validations, 20}});
  }

  if (test == "device") {
    knobs.interval = 256;
    knobs.device = 0.005;
    knobs.device_after_valid = 0.5;
    knobs.device_after_tap = 0.8;
    Bench bench(knobs, seed);
    bench.run(30000);
    const auto &c = bench.model().counts();
    return report("device", seed, bench,
                  {{"gate answers", c.gate_done, 50}, {"gate reuses", c.gate_reuse, 5}, {"validations", c.validations, 20}});
  }

  if (test == "highwater") {
    knobs.interval = 4096;
    knobs.undo_mark = 40;
    knobs.replay_mark = 12;
    knobs.record = 0.1;
    Bench bench(knobs, seed);
    bench.run(8000);
    const auto &c = bench.model().counts();
    return report("highwater", seed, bench, {{"validations", c.validations, 20}});
  }

  if (test == "held") {
    knobs.interval = 256;
    knobs.device_after_tap = 0.7;
    knobs.undo_mark = 60;
    Bench bench(knobs, seed);
    bench.run(30000);
    const auto &c = bench.model().counts();
    return report("held", seed, bench, {{"held pulses", c.held_sent, 20}, {"gate reuses", c.gate_reuse, 10}});
  }

  if (test == "alarm_tap") {
    knobs.interval = 256;
    knobs.device_after_tap = 0.5;
    knobs.undo_mark = 100;
    knobs.resume_horizon = false;
    knobs.alarm_after_reuse = 0.2;
    Bench bench(knobs, seed);
    for (int round = 0; round < 6; ++round) {
      for (int offset = 0; offset <= ckpt::kValidateDelay; ++offset) {
        bench.schedule_alarm_in_tap(offset, round >= 4);
        bench.run(1500);
      }
    }
    const auto &c = bench.model().counts();
    return report("alarm_tap", seed, bench,
                  {{"alarm at b", c.alarm_at[0], 3},
                   {"alarm at b+1", c.alarm_at[1], 3},
                   {"alarm at b+2", c.alarm_at[2], 3},
                   {"alarm at b+3", c.alarm_at[3], 3},
                   {"alarm at b+4", c.alarm_at[4], 3},
                   {"escalated alarms", bench.escalations(), 8},
                   {"alarms after a reuse", bench.reuse_alarms(), 2},
                   {"validations", c.validations, 10}});
  }

  if (test == "restore") {
    knobs.interval = 256;
    knobs.device = 0.005;
    Bench bench(knobs, seed);
    bench.run(50);
    // first rollback goes to the reset image
    bench.schedule_alarm(1);
    bench.run(400);
    for (int round = 0; round < 8; ++round) {
      bench.run(700 + 97 * round);
      bench.schedule_alarm(1);
      bench.run(200);
    }
    const auto &c = bench.model().counts();
    return report("restore", seed, bench,
                  {{"rollbacks", c.rollbacks, 9},
                   {"reverts", c.reverts, 9},
                   {"restore words", bench.restores_checked(), 9 * kArchWords}});
  }

  if (test == "inactive") {
    knobs.active = false;
    knobs.device = 0.05;
    knobs.undo_mark = 20;
    knobs.replay_mark = 5;
    knobs.horizon = 0.01;
    Bench bench(knobs, seed);
    bench.run(10000);
    const auto &c = bench.model().counts();
    int status = report("inactive", seed, bench, {{"split answers", bench.split_answers(), 50}});
    if (c.requests != 0 || bench.hold_cycles() != 0) {
      std::printf("ERROR inactive: checkpoint requests in split mode\n");
      status = 1;
    }
    return status;
  }

  if (test == "reset") {
    knobs.interval = 256;
    knobs.device = 0.01;
    knobs.undo_mark = 80;
    knobs.alarm = 0.0005;
    knobs.reset = 0.001;
    Bench bench(knobs, seed);
    bench.run(20000);
    const auto &c = bench.model().counts();
    return report("reset", seed, bench, {{"resets", bench.resets(), 6}, {"validations", c.validations, 10}});
  }

  if (test == "random") {
    knobs.interval = 256 + (seed * 97) % 512;
    knobs.device = 0.01;
    knobs.device_after_valid = 0.2;
    knobs.device_after_tap = 0.2;
    knobs.undo_mark = 60;
    knobs.replay_mark = 20;
    knobs.alarm = 0.0008;
    knobs.horizon = 0.001;
    knobs.max_drain = 5;
    Bench bench(knobs, seed);
    bench.run(40000);
    const auto &c = bench.model().counts();
    return report("random", seed, bench,
                  {{"validations", c.validations, 20}, {"rollbacks", c.rollbacks, 3}, {"gate reuses", c.gate_reuse, 1}});
  }

  std::printf("ERROR unknown test %s\n", test.c_str());
  return 2;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "--test=", 7) == 0) test = argv[i] + 7;
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoull(argv[i] + 7, nullptr, 0);
  }
  if (test.empty()) {
    std::printf("usage: tb_ckpt --test=<name> [--seed=<n>]\n");
    return 2;
  }
  return run_test(test, seed);
}
