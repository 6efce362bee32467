#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcw_replay_log.h"
#include "Vcw_replay_log___024root.h"
#include "replay_model.h"
#include "verilated.h"

namespace {

using replay::Type;

// lockstep and core timing from the interface specification
constexpr int kVerifyDelay = 4;
constexpr uint64_t kFlushCycles = 5;
constexpr uint64_t kReadSpacing = 3;
constexpr uint64_t kRefillCycles = 5;
// a trap is decided two cycles before the retire port shows it, a read value one cycle before
constexpr int kTrapLead = 2;
constexpr int kReadLead = 1;
// cycles between an event and the pulse it causes
constexpr uint64_t kOutcomeWindow = 2;

constexpr unsigned kTrapNone = 0;
constexpr unsigned kTrapException = 1;
constexpr unsigned kTrapInterrupt = 2;
constexpr unsigned kTrapDebug = 3;
constexpr unsigned kCauseHalt = 3;
constexpr unsigned kCauseEbreak = 1;
constexpr unsigned kCauseIllegal = 2;
constexpr unsigned kReplayIrq = 0;
constexpr unsigned kReplayDebug = 1;
constexpr unsigned kIrqCauses[] = {3, 7, 11};
constexpr uint32_t kCsrMcycle = 0xB00;

// stored entry bits: step, value and kind words, each followed by its check byte
constexpr int kStepCodeBits = 72;
constexpr int kValueCodeBits = 72;
constexpr int kMetaCodeBits = 14;
constexpr int kEntryBits = kStepCodeBits + kValueCodeBits + kMetaCodeBits;

enum Divergence { kNoDivergence, kReadAtPlain, kReadAfterLast, kSkipTrap, kWrongCause, kSkipRead };

struct Event {
  bool valid = false;
  bool drained = false;
  uint64_t step = 0;
  Type type = replay::kPlain;
  unsigned cause = 0;
  uint64_t value = 0;
};

struct Outputs {
  bool event_valid = false;
  uint64_t event_step = 0;
  unsigned event_kind = 0;
  unsigned event_cause = 0;
  bool read_valid = false;
  uint64_t read_value = 0;
  bool full = false;
};

struct Checkpoint {
  uint64_t step = 0;
  unsigned pos = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    dut_ = std::make_unique<Vcw_replay_log>(ctx_.get());
    reset(3);
  }

  ~Bench() { dut_->final(); }

  // stimulus knobs
  bool active = true;
  double event_rate = 0.6;
  double read_rate = 0.15;
  double irq_rate = 0.08;
  double debug_rate = 0.03;
  double ebreak_rate = 0.02;
  double exception_rate = 0.04;
  double ckpt_rate = 0.01;
  double alarm_rate = 0.0;
  bool drain_events = false;
  bool ecc_singles = false;
  bool ecc_doubles = false;
  Divergence divergence = kNoDivergence;
  // recordable events retire even when the log is full
  bool ignore_full = false;
  uint64_t horizon_cut = 0;
  // escalation in the replay start cycle, or this many cycles into replay
  bool stop_at_start = false;
  unsigned stop_in_replay = 0;

  int errors = 0;
  uint64_t cycle = 0;
  replay::Model model;
  unsigned rollbacks = 0;
  unsigned replays = 0;
  unsigned ends = 0;
  unsigned horizon_starts = 0;
  unsigned mismatches = 0;
  unsigned replayed_entries = 0;
  unsigned lost_starts = 0;
  unsigned corr_seen = 0;
  unsigned uncorr_seen = 0;
  unsigned singles = 0;
  unsigned doubles = 0;
  unsigned start_stops = 0;
  unsigned replay_stops = 0;
  bool escalated = false;
  bool full_seen = false;
  bool verbose = false;

  void error(const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  unsigned below(unsigned n) { return unsigned(rng_() % n); }

  void reset(int cycles) {
    dut_->rst_n = 0;
    drive_idle();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      dut_->clk = 1;
      dut_->eval();
    }
    dut_->rst_n = 1;
    dut_->clk = 0;
    dut_->eval();
    if (dut_->high || dut_->full || dut_->vpos || dut_->replay_active || dut_->event_valid || dut_->read_valid ||
        dut_->replay_end || dut_->mismatch) {
      error("outputs after reset");
    }
    model.reset();
    history_.clear();
    core_step_ = 0;
    mode_ = kRun;
    hold_until_ = cycle;
    read_seen_ = false;
    pipe_.assign(kVerifyDelay, Event{});
    verified_ = false;
    target_ = Checkpoint{};
    boundary_pending_ = false;
    window_open_ = false;
    expect_end_ = false;
    expect_mismatch_ = false;
    diverged_ = false;
    escalated = false;
    stop_ = false;
    forced_.clear();
    outs_.assign(kTrapLead + 1, Outputs{});
    planned_start_ = false;
    planned_resume_ = false;
  }

  void drive_idle() {
    dut_->cfg_active = active;
    dut_->ret_valid = 0;
    dut_->ret_step = 0;
    dut_->ret_input_read = 0;
    dut_->ret_trap_kind = 0;
    dut_->ret_trap_cause = 0;
    dut_->rb_start = 0;
    dut_->vfy_valid = 0;
    dut_->vfy_step = 0;
    dut_->vfy_insn = 0;
    dut_->vfy_input_read = 0;
    dut_->vfy_trap_kind = 0;
    dut_->vfy_trap_cause = 0;
    dut_->vfy_rd_data = 0;
    dut_->free_valid = 0;
    dut_->free_pos = 0;
    dut_->replay_start = 0;
    dut_->replay_stop = 0;
    dut_->replay_from = 0;
    dut_->replay_step = 0;
    dut_->replay_horizon = 0;
  }

  bool replaying() const { return mode_ == kReplay; }
  bool halted() const { return mode_ == kHalted; }
  bool window_open() const { return window_open_; }
  Vcw_replay_log* dut() { return dut_.get(); }

  void request_alarm() { alarm_request_ = true; }
  void request_boundary() { boundary_request_ = true; }

  // the next events outside replay, each retired as soon as the hold rules allow
  void force(Type type) { forced_.push_back(type); }
  size_t forced_left() const { return forced_.size(); }

  // one clock cycle
  void step() {
    dut_->clk = 0;
    dut_->eval();
    Outputs now;
    now.event_valid = dut_->event_valid;
    now.event_step = dut_->event_step;
    now.event_kind = dut_->event_kind;
    now.event_cause = dut_->event_cause;
    now.read_valid = dut_->read_valid;
    now.read_value = dut_->read_value;
    now.full = dut_->full;
    outs_.push_back(now);
    outs_.pop_front();
    check_outputs();

    // rollback and checkpoint events of this cycle
    const bool alarm = take_alarm();
    const bool boundary = take_boundary();
    const bool validate = boundary_pending_ && cycle == boundary_cycle_ + kVerifyDelay && !alarm;
    const bool start = planned_start_ && cycle == start_cycle_;
    if (start && stop_at_start) stop_for(true);
    if (stop_in_replay > 0 && replaying() && !escalated && cycle == replay_started_ + stop_in_replay) {
      stop_for(false);
    }
    if (planned_resume_ && cycle == resume_cycle_) resume();

    Event ret;
    if (!boundary) ret = decide(alarm);
    Event vfy = pipe_.front();
    pipe_.pop_front();
    if (alarm) {
      for (const Event& event : pipe_) {
        if (event.valid) model.discard(event.type, event.step);
      }
      if (vfy.valid) model.discard(vfy.type, vfy.step);
      pipe_.assign(kVerifyDelay - 1, Event{});
      vfy = Event{};
    }

    drive(ret, vfy);
    dut_->rb_start = alarm;
    dut_->free_valid = validate;
    dut_->free_pos = model.vpos;
    dut_->replay_start = start;
    dut_->replay_stop = stop_;
    dut_->replay_from = target_.pos;
    dut_->replay_step = target_.step;
    dut_->replay_horizon = start_horizon_;
    dut_->cfg_active = active;
    if (start) inject_errors();
    dut_->clk = 0;
    dut_->eval();
    if (verbose) {
      std::printf("%5llu mode %d ret %d s%llu t%d | vfy %d s%llu t%d | rb %d st %d fr %d | act %d ev %d s%llu rd %d | "
                  "vpos %u/%u end %u res %u | end %d mis %d\n",
                  (unsigned long long)cycle, int(mode_), ret.valid, (unsigned long long)ret.step, int(ret.type),
                  vfy.valid, (unsigned long long)vfy.step, int(vfy.type), alarm, start, validate,
                  dut_->replay_active, dut_->event_valid, (unsigned long long)dut_->event_step, dut_->read_valid,
                  unsigned(dut_->vpos), model.vpos, model.end, model.reserved(), dut_->replay_end, dut_->mismatch);
    }

    // reference
    if (ret.valid && !ret.drained && active) {
      model.retire(ret.type, ret.step);
      if (mode_ == kReplay || replay_tail_) model.consume(ret.step);
    }
    if (vfy.valid && active) {
      const bool in_order = model.verify(vfy.type, vfy.step, vfy.cause, vfy.value);
      if (!in_order && !escalated && !ignore_full) error("verified event out of order");
      last_verified_ = vfy.step;
      verified_ = true;
    }
    if (validate) {
      target_ = Checkpoint{boundary_step_, model.vpos};
      model.free(model.vpos);
      boundary_pending_ = false;
      if (window_open_ && boundary_step_ >= horizon_) window_open_ = false;
    }
    if (alarm) begin_rollback();
    if (start && !stop_) {
      if (model.lost) {
        expect(expect_mismatch_, mismatch_by_);
        lost_starts++;
      } else if (target_.step >= start_horizon_) {
        expect(expect_end_, end_by_);
        horizon_starts++;
      }
      model.start(target_.pos, start_horizon_);
      replayed_entries += unsigned(model.pending.size());
    }
    pipe_.push_back(ret.drained ? Event{} : ret);
    replay_tail_ = false;

    dut_->clk = 1;
    dut_->eval();
    cycle++;
  }

 private:
  enum Mode { kRun, kHalted, kReplay };

  bool take_alarm() {
    if (halted() || replaying() || window_open_ || escalated || !active) {
      alarm_request_ = false;
      return false;
    }
    const bool alarm = alarm_request_ || chance(alarm_rate);
    alarm_request_ = false;
    return alarm;
  }

  bool take_boundary() {
    if (boundary_pending_ || halted() || escalated) {
      boundary_request_ = false;
      return false;
    }
    const bool boundary = boundary_request_ || chance(ckpt_rate);
    boundary_request_ = false;
    if (!boundary) return false;
    boundary_pending_ = true;
    boundary_cycle_ = cycle;
    boundary_step_ = core_step_;
    return true;
  }

  void begin_rollback() {
    rollbacks++;
    mode_ = kHalted;
    window_open_ = true;
    boundary_pending_ = false;
    horizon_ = verified_ ? last_verified_ + 1 : 0;
    alarm_cycle_ = cycle;
    drain_left_ = drain_events ? 1 + below(2) : 0;
    start_horizon_ = horizon_;
    if (horizon_cut != 0 && model.entries.size() > 0) {
      // the controller passes a horizon that leaves the last entry unreplayed
      const uint64_t last = model.entries.back().step;
      if (last > target_.step) start_horizon_ = last;
    }
    // the controller rewinds the log in every rollback, also at the horizon
    const uint64_t delay = 8 + below(30);
    planned_start_ = true;
    start_cycle_ = cycle + delay;
    planned_resume_ = true;
    resume_cycle_ = start_cycle_ + below(3);
  }

  void resume() {
    planned_resume_ = false;
    planned_start_ = false;
    core_step_ = target_.step;
    hold_until_ = cycle + kRefillCycles;
    if (target_.step < start_horizon_) {
      replays++;
      mode_ = kReplay;
      replay_started_ = start_cycle_;
      diverged_ = false;
      diverge_step_ = pick_divergence();
    } else {
      mode_ = kRun;
      if (model.vpos != target_.pos || model.end != target_.pos) error("log not at the target without replay");
    }
  }

  // step at which the core leaves the recorded path, or the horizon when it does not
  uint64_t pick_divergence() {
    std::vector<uint64_t> candidates;
    uint64_t last_entry = target_.step;
    bool any_entry = false;
    for (uint64_t step = target_.step; step < start_horizon_; step++) {
      const Type type = history_[step].type;
      if (replay::recordable(type)) {
        last_entry = step;
        any_entry = true;
      }
    }
    for (uint64_t step = target_.step; step < start_horizon_; step++) {
      const Type type = history_[step].type;
      switch (divergence) {
        case kReadAtPlain:
          if (type == replay::kPlain) candidates.push_back(step);
          break;
        case kReadAfterLast:
          if (type == replay::kPlain && (!any_entry || step > last_entry)) candidates.push_back(step);
          break;
        case kSkipTrap:
          if (type == replay::kIrq || type == replay::kDebug) candidates.push_back(step);
          break;
        case kWrongCause:
          if (type == replay::kIrq) candidates.push_back(step);
          break;
        case kSkipRead:
          if (type == replay::kRead) candidates.push_back(step);
          break;
        default:
          break;
      }
    }
    if (candidates.empty()) return start_horizon_;
    return candidates[below(unsigned(candidates.size()))];
  }

  bool read_spacing_ok() const { return !read_seen_ || cycle >= last_read_ + kReadSpacing; }

  // the main core, which retires at most one event per cycle
  Event decide(bool alarm) {
    Event event;
    if (alarm || halted()) {
      if (drain_left_ > 0 && !alarm) {
        drain_left_--;
        event.valid = true;
        event.drained = true;
        event.step = core_step_++;
        // the halt holds back traps, so only the first drained event can be a trap entry
        if (cycle == alarm_cycle_ + 1 && !trap_held() && chance(0.5)) {
          event.type = replay::kIrq;
        } else if (!read_held() && read_spacing_ok()) {
          event.type = replay::kRead;
          read_seen_ = true;
          last_read_ = cycle;
        }
        event.cause = kIrqCauses[0];
      }
      return event;
    }
    if (cycle < hold_until_ || !chance(event_rate)) return event;
    event.valid = true;
    event.step = core_step_;
    if (mode_ == kReplay) {
      if (!replay_event(event)) return Event{};
    } else {
      run_event(event);
      if (!event.valid) return event;
      if (history_.size() <= core_step_) history_.resize(core_step_ + 1);
      history_[core_step_] = event;
    }
    core_step_++;
    if (event.type == replay::kRead) {
      read_seen_ = true;
      last_read_ = cycle;
    } else if (event.type != replay::kPlain) {
      hold_until_ = cycle + kFlushCycles;
    }
    if (mode_ == kReplay && core_step_ == start_horizon_) {
      mode_ = kRun;
      replay_tail_ = true;
      if (diverged_) {
        if (expect_mismatch_) mismatch_by_ = std::min(mismatch_by_, cycle + kOutcomeWindow);
      } else {
        if (start_horizon_ != horizon_) {
          expect(expect_mismatch_, mismatch_by_);
        } else {
          expect(expect_end_, end_by_);
        }
      }
    }
    return event;
  }

  void expect(bool& flag, uint64_t& by) {
    flag = true;
    by = cycle + kOutcomeWindow;
  }

  // an input read waits in writeback on the current full, a trap entry was decided in
  // memory two cycles before it retires
  bool read_held() const { return dut_->full && !ignore_full; }
  bool trap_held() const { return outs_[outs_.size() - 1 - kTrapLead].full && !ignore_full; }

  void run_forced(Event& event) {
    const Type type = forced_.front();
    const bool held = type == replay::kRead ? read_held() || !read_spacing_ok() : trap_held();
    if (held) {
      event.valid = false;
      return;
    }
    forced_.pop_front();
    event.type = type;
    if (type == replay::kRead) event.value = rng_();
    if (type == replay::kIrq) event.cause = kIrqCauses[below(3)];
    if (type == replay::kDebug) event.cause = kCauseHalt;
  }

  void run_event(Event& event) {
    if (dut_->full && !ignore_full) full_seen = true;
    if (!forced_.empty()) {
      run_forced(event);
      return;
    }
    const double pick = std::uniform_real_distribution<double>(0.0, 1.0)(rng_);
    double edge = read_rate;
    if (pick < edge) {
      // an input read waits while the log is full or the previous read is recent
      if (read_held() || !read_spacing_ok()) {
        event.valid = false;
        return;
      }
      event.type = replay::kRead;
      event.value = rng_();
      return;
    }
    edge += irq_rate;
    if (pick < edge) {
      if (!trap_held()) {
        event.type = replay::kIrq;
        event.cause = kIrqCauses[below(3)];
      }
      return;
    }
    edge += debug_rate;
    if (pick < edge) {
      if (!trap_held()) {
        event.type = replay::kDebug;
        event.cause = kCauseHalt;
      }
      return;
    }
    edge += ebreak_rate;
    if (pick < edge) {
      event.type = replay::kEbreak;
      event.cause = kCauseEbreak;
      return;
    }
    edge += exception_rate;
    if (pick < edge) {
      event.type = replay::kException;
      event.cause = kCauseIllegal;
    }
  }

  // re-execution: the same program, with traps and read values taken from the log
  bool replay_event(Event& event) {
    const Event& original = history_[core_step_];
    event.type = original.type;
    event.cause = original.cause;
    event.value = original.value;
    // after a divergence or an escalation the log no longer has to keep up
    if (diverged_ || escalated) return !(event.type == replay::kRead && !read_spacing_ok());
    if (core_step_ == diverge_step_) {
      switch (divergence) {
        case kReadAtPlain:
        case kReadAfterLast:
          if (!read_spacing_ok()) return false;
          event.type = replay::kRead;
          event.value = rng_();
          break;
        case kSkipTrap:
        case kSkipRead:
          event.type = replay::kPlain;
          event.cause = 0;
          event.value = 0;
          break;
        case kWrongCause:
          event.cause = event.cause == kIrqCauses[0] ? kIrqCauses[1] : kIrqCauses[0];
          break;
        default:
          break;
      }
      diverged_ = true;
      expect(expect_mismatch_, mismatch_by_);
      // a skipped read is caught by the next read or at the horizon at the latest
      if (divergence == kSkipRead) mismatch_by_ = ~uint64_t(0);
      return true;
    }
    if (event.type == replay::kRead) {
      if (!read_spacing_ok()) return false;
      const Outputs& seen = outs_[outs_.size() - 1 - kReadLead];
      if (!seen.read_valid || seen.read_value != original.value) {
        error("read value not presented in time");
        event.value = rng_();
      }
    } else if (event.type == replay::kIrq || event.type == replay::kDebug) {
      const Outputs& seen = outs_[outs_.size() - 1 - kTrapLead];
      const unsigned kind = event.type == replay::kDebug ? kReplayDebug : kReplayIrq;
      const bool taken = seen.event_valid && seen.event_step == core_step_ && seen.event_kind == kind &&
                         (kind == kReplayDebug || seen.event_cause == event.cause);
      if (!taken) {
        error("trap entry not presented in time");
        event.type = replay::kPlain;
        event.cause = 0;
      }
    }
    return true;
  }

  void drive(const Event& ret, const Event& vfy) {
    dut_->ret_valid = ret.valid;
    dut_->ret_step = ret.valid ? ret.step : 0;
    dut_->ret_input_read = ret.valid && ret.type == replay::kRead;
    dut_->ret_trap_kind = ret.valid ? trap_kind(ret.type) : 0;
    dut_->ret_trap_cause = ret.valid ? ret.cause : 0;
    dut_->vfy_valid = vfy.valid;
    dut_->vfy_step = vfy.valid ? vfy.step : 0;
    dut_->vfy_insn = vfy.valid && vfy.type == replay::kRead ? (kCsrMcycle << 20) | (10u << 7) | 0x2073u : 0;
    dut_->vfy_input_read = vfy.valid && vfy.type == replay::kRead;
    dut_->vfy_trap_kind = vfy.valid ? trap_kind(vfy.type) : 0;
    dut_->vfy_trap_cause = vfy.valid ? vfy.cause : 0;
    dut_->vfy_rd_data = vfy.valid && vfy.type == replay::kRead ? vfy.value : 0;
  }

  static unsigned trap_kind(Type type) {
    switch (type) {
      case replay::kIrq:
        return kTrapInterrupt;
      case replay::kDebug:
      case replay::kEbreak:
        return kTrapDebug;
      case replay::kException:
        return kTrapException;
      default:
        return kTrapNone;
    }
  }

  void check_outputs() {
    if (!active) {
      if (dut_->high || dut_->full || dut_->vpos || dut_->replay_active || dut_->event_valid || dut_->read_valid) {
        error("activity in split mode");
      }
      return;
    }
    // after the stop cycle nothing is replayed, and a start in that cycle leaves the log alone
    if (stop_ && cycle > stop_cycle_) {
      if (dut_->replay_active || dut_->event_valid || dut_->read_valid) error("replay after the stop");
      if (stop_was_start_ && dut_->vpos != vpos_at_stop_) error("vpos moved by a start in the stop cycle");
    }
    if (dut_->err_corr) corr_seen++;
    if (dut_->err_uncorr) {
      uncorr_seen++;
      escalate();
    }
    if (escalated) {
      // the rollback controller goes to the safe state, nothing further is expected
      expect_end_ = false;
      expect_mismatch_ = false;
      return;
    }
    if (dut_->vpos != model.vpos) error("vpos differs from the model");
    const auto* root = dut_->rootp;
    const unsigned reserved = unsigned(root->cw_replay_log__DOT__stored_q) +
                              unsigned(__builtin_popcount(root->cw_replay_log__DOT__pend_q));
    if (reserved != model.reserved()) error("reserved count differs from the model");
    if (dut_->high != (model.reserved() >= replay::kHigh)) error("high differs from the model");
    if (dut_->full != (model.reserved() >= replay::kHold)) error("full differs from the model");
    if (model.reserved() > replay::kDepth && !ignore_full) error("reserved count beyond the depth");

    // presented entries are the oldest of their kind not yet taken
    if (!escalated && !diverged_ && (mode_ == kReplay || replay_tail_)) {
      if (dut_->event_valid) {
        const replay::Entry* next = model.next_event();
        const unsigned kind = next && next->type == replay::kDebug ? kReplayDebug : kReplayIrq;
        if (!next || dut_->event_step != next->step || dut_->event_kind != kind ||
            (kind == kReplayIrq && dut_->event_cause != next->cause)) {
          error("presented trap entry is not the next one");
        }
      }
      if (dut_->read_valid) {
        const replay::Entry* next = model.next_read();
        if (!next || dut_->read_value != next->value) error("presented read is not the next one");
      }
    }
    if (mode_ == kReplay && cycle > replay_started_ + 1 && !dut_->replay_active && !dut_->mismatch) {
      error("replay_active low during replay");
    }

    // outcome pulses
    if (dut_->replay_end) {
      ends++;
      if (!expect_end_) error("unexpected replay_end");
      expect_end_ = false;
      if (!model.pending.empty()) error("replay_end with entries left");
    }
    if (dut_->mismatch) {
      mismatches++;
      if (!expect_mismatch_) error("unexpected mismatch");
      expect_mismatch_ = false;
      escalate();
    }
    if (expect_end_ && cycle > end_by_) {
      error("replay_end missing");
      expect_end_ = false;
    }
    if (expect_mismatch_ && cycle > mismatch_by_) {
      error("mismatch missing");
      expect_mismatch_ = false;
      escalate();
    }
  }

  void stop_for(bool at_start) {
    if (at_start && target_.step < start_horizon_) start_stops++;
    if (!at_start && dut_->replay_active) replay_stops++;
    stop_was_start_ = at_start;
    vpos_at_stop_ = dut_->vpos;
    escalate();
  }

  // the safe state halts both cores until the next reset, and the controller stops the log from the
  // escalation cycle on
  void escalate() {
    if (!stop_) {
      stop_ = true;
      stop_cycle_ = cycle;
    }
    escalated = true;
    mode_ = kHalted;
    drain_left_ = 0;
    planned_start_ = false;
    planned_resume_ = false;
  }

  void flip(unsigned pos, int bit) {
    auto& mem = dut_->rootp->cw_replay_log__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    mem[pos % replay::kDepth][bit / 32] ^= 1u << (bit % 32);
  }

  void inject_errors() {
    if (!ecc_singles && !ecc_doubles) return;
    for (const replay::Entry& entry : model.entries) {
      if (replay::Model::offset(target_.pos, entry.pos) >= replay::Model::offset(target_.pos, model.end)) continue;
      if (ecc_singles && chance(0.4)) {
        flip(entry.pos, int(below(kEntryBits)));
        singles++;
      } else if (ecc_doubles && chance(0.3)) {
        const int which = int(below(3));
        const int base = which == 0 ? 0 : which == 1 ? kStepCodeBits : kStepCodeBits + kValueCodeBits;
        const int width = which == 2 ? kMetaCodeBits : kStepCodeBits;
        const int first = int(below(unsigned(width)));
        const int second = (first + 1 + int(below(unsigned(width - 1)))) % width;
        flip(entry.pos, base + first);
        flip(entry.pos, base + second);
        doubles++;
      }
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcw_replay_log> dut_;

  std::vector<Event> history_;
  uint64_t core_step_ = 0;
  Mode mode_ = kRun;
  uint64_t hold_until_ = 0;
  bool read_seen_ = false;
  uint64_t last_read_ = 0;
  unsigned drain_left_ = 0;
  uint64_t alarm_cycle_ = 0;
  std::deque<Type> forced_;
  std::deque<Event> pipe_;
  std::deque<Outputs> outs_;
  bool verified_ = false;
  uint64_t last_verified_ = 0;

  Checkpoint target_;
  bool boundary_request_ = false;
  bool boundary_pending_ = false;
  uint64_t boundary_cycle_ = 0;
  uint64_t boundary_step_ = 0;

  bool alarm_request_ = false;
  bool window_open_ = false;
  uint64_t horizon_ = 0;
  uint64_t start_horizon_ = 0;
  bool planned_start_ = false;
  uint64_t start_cycle_ = 0;
  bool planned_resume_ = false;
  uint64_t resume_cycle_ = 0;
  uint64_t replay_started_ = 0;
  bool replay_tail_ = false;

  bool expect_end_ = false;
  uint64_t end_by_ = 0;
  bool expect_mismatch_ = false;
  uint64_t mismatch_by_ = 0;
  bool diverged_ = false;
  uint64_t diverge_step_ = 0;

  bool stop_ = false;
  uint64_t stop_cycle_ = 0;
  bool stop_was_start_ = false;
  unsigned vpos_at_stop_ = 0;
};

void run(Bench& bench, unsigned cycles) {
  for (unsigned i = 0; i < cycles; i++) bench.step();
}

// runs until the rollback has replayed and the window has closed, or the bench escalated
void settle(Bench& bench, unsigned limit) {
  for (unsigned i = 0; i < limit && (bench.halted() || bench.replaying()) && !bench.escalated; i++) bench.step();
  for (unsigned i = 0; i < 8; i++) bench.step();
  for (unsigned i = 0; i < limit && bench.window_open() && !bench.escalated; i++) {
    if (i % 20 == 0) bench.request_boundary();
    bench.step();
  }
}

// one rollback with a validation some way back and recorded events after it
void rollback(Bench& bench, unsigned before, unsigned after) {
  bench.request_boundary();
  run(bench, before);
  bench.request_boundary();
  const double rate = bench.ckpt_rate;
  bench.ckpt_rate = 0.0;
  run(bench, after);
  bench.request_alarm();
  bench.step();
  bench.ckpt_rate = rate;
  settle(bench, 4000);
}

int test_record(Bench& bench) {
  bench.ckpt_rate = 0.02;
  run(bench, 20000);
  return bench.errors;
}

int test_alarm(Bench& bench) {
  bench.drain_events = true;
  bench.event_rate = 0.9;
  bench.read_rate = 0.3;
  bench.irq_rate = 0.2;
  for (int round = 0; round < 40; round++) rollback(bench, 20 + bench.below(50), 3 + bench.below(20));
  return bench.errors;
}

// an input read in writeback and an interrupt entry in memory both pass the last low sample of
// full, which takes the log from 62 reserved to exactly its depth
void read_irq_pair(Bench& bench) {
  bench.read_rate = 0.0;
  bench.irq_rate = 0.0;
  bench.debug_rate = 0.0;
  bench.ebreak_rate = 0.0;
  bench.exception_rate = 0.0;
  bench.ckpt_rate = 0.0;
  bench.event_rate = 1.0;
  run(bench, 2 * kVerifyDelay);
  bench.request_boundary();
  run(bench, 2 * kVerifyDelay);
  if (bench.model.reserved() != 0) bench.error("log not empty after the validation");

  for (unsigned i = 0; i < replay::kHigh; i++) bench.force(replay::kRead);
  for (unsigned i = 0; i < 1000 && bench.forced_left() > 0; i++) bench.step();
  run(bench, 1);
  if (bench.model.reserved() != replay::kHigh || bench.dut()->full || !bench.dut()->high) {
    bench.error("log not at 62 reserved with full low");
  }

  // the interrupt entry retires in the cycle after the read, when full is already high
  bench.force(replay::kRead);
  bench.force(replay::kIrq);
  bool irq_under_full = false;
  for (unsigned i = 0; i < 20 && bench.forced_left() > 0; i++) {
    const bool full = bench.dut()->full;
    const size_t left = bench.forced_left();
    bench.step();
    if (left == 1 && bench.forced_left() == 0) irq_under_full = full;
  }
  if (bench.forced_left() != 0 || !irq_under_full) bench.error("pair did not retire around the rise of full");
  if (bench.model.reserved() != replay::kDepth) bench.error("pair did not reserve the whole log");

  // further events are held, and both of the pair are written
  bench.read_rate = 0.3;
  bench.irq_rate = 0.3;
  bench.debug_rate = 0.1;
  run(bench, 200);
  const unsigned stored = bench.dut()->rootp->cw_replay_log__DOT__stored_q;
  if (bench.model.lost || bench.model.entries.size() != replay::kDepth || stored != replay::kDepth) {
    bench.error("event lost at the depth");
  }

  // a rollback replays all 64 entries without a mismatch
  const unsigned replays = bench.replays;
  const unsigned ends = bench.ends;
  const unsigned mismatches = bench.mismatches;
  const unsigned entries = bench.replayed_entries;
  bench.request_alarm();
  bench.step();
  settle(bench, 4000);
  if (bench.replays != replays + 1 || bench.ends != ends + 1 || bench.mismatches != mismatches ||
      bench.replayed_entries != entries + replay::kDepth) {
    bench.error("full log after the pair not replayed");
  }
}

int test_full(Bench& bench) {
  bench.ckpt_rate = 0.0;
  bench.event_rate = 1.0;
  bench.read_rate = 0.3;
  bench.irq_rate = 0.3;
  bench.debug_rate = 0.1;
  for (int round = 0; round < 10; round++) {
    bench.request_boundary();
    run(bench, 1500);
    if (!bench.dut()->full && !bench.dut()->high) bench.error("log did not fill");
  }
  if (!bench.full_seen) bench.error("full never seen");
  // a rollback from a full log replays every entry
  rollback(bench, 1, 1500);
  read_irq_pair(bench);
  return bench.errors;
}

int test_replay(Bench& bench) {
  for (int round = 0; round < 60; round++) rollback(bench, 10 + bench.below(100), 10 + bench.below(300));
  std::printf("%u replays, %u entries replayed, %u ends\n", bench.replays, bench.replayed_entries, bench.ends);
  if (bench.replays == 0 || bench.ends != bench.replays + bench.horizon_starts) bench.error("replays did not all end");
  return bench.errors;
}

int test_read_spacing(Bench& bench) {
  bench.event_rate = 1.0;
  bench.read_rate = 0.45;
  bench.irq_rate = 0.25;
  bench.debug_rate = 0.1;
  bench.ebreak_rate = 0.0;
  bench.exception_rate = 0.0;
  for (int round = 0; round < 60; round++) rollback(bench, 5 + bench.below(50), 10 + bench.below(150));
  std::printf("%u replays, %u entries replayed\n", bench.replays, bench.replayed_entries);
  if (bench.ends != bench.replays + bench.horizon_starts) bench.error("replays did not all end");
  return bench.errors;
}

int test_vpos(Bench& bench) {
  bench.ckpt_rate = 0.08;
  for (int round = 0; round < 40; round++) {
    bench.request_boundary();
    run(bench, 20);
    bench.request_alarm();
    bench.step();
    settle(bench, 4000);
  }
  return bench.errors;
}

int test_horizon_empty(Bench& bench) {
  for (int round = 0; round < 30; round++) {
    bench.read_rate = 0.2;
    bench.irq_rate = 0.1;
    run(bench, 50);
    bench.request_boundary();
    run(bench, 6);
    // only events that are never recorded after the target
    bench.read_rate = 0.0;
    bench.irq_rate = 0.0;
    bench.debug_rate = 0.0;
    bench.ckpt_rate = 0.0;
    run(bench, 10 + bench.below(40));
    const unsigned before = bench.replays;
    bench.request_alarm();
    bench.step();
    settle(bench, 4000);
    if (bench.replays != before + 1) bench.error("no replay without entries");
    bench.debug_rate = 0.03;
    bench.ckpt_rate = 0.01;
  }
  if (bench.ends != bench.replays + bench.horizon_starts) bench.error("empty replays did not end");
  return bench.errors;
}

int test_no_replay(Bench& bench) {
  for (int round = 0; round < 30; round++) {
    run(bench, 30 + bench.below(50));
    bench.ckpt_rate = 0.0;
    run(bench, kVerifyDelay + 2);
    bench.request_boundary();
    // nothing retires after the boundary before the alarm, so the target is the horizon
    const double rate = bench.event_rate;
    bench.event_rate = 0.0;
    run(bench, 5 + bench.below(3));
    bench.request_alarm();
    bench.step();
    bench.event_rate = rate;
    const unsigned before = bench.replays;
    const unsigned ends = bench.ends;
    settle(bench, 4000);
    if (bench.replays != before) bench.error("replay started at the horizon");
    if (bench.ends != ends + 1) bench.error("start at the horizon did not end");
    bench.ckpt_rate = 0.01;
  }
  return bench.errors;
}

int test_mismatch(Bench& bench, Divergence divergence) {
  bench.divergence = divergence;
  unsigned tried = 0;
  for (int round = 0; round < 30; round++) {
    const unsigned before = bench.mismatches;
    rollback(bench, 10 + bench.below(50), 40 + bench.below(150));
    if (bench.escalated) {
      tried++;
      if (bench.mismatches != before + 1) bench.error("escalation without a mismatch");
      bench.reset(2);
    }
  }
  std::printf("%u mismatches in %u escalated rounds\n", bench.mismatches, tried);
  if (tried < 5) bench.error("too few rounds reached the divergence");
  return bench.errors;
}

int test_mismatch_horizon(Bench& bench) {
  bench.horizon_cut = 1;
  bench.read_rate = 0.3;
  unsigned tried = 0;
  for (int round = 0; round < 30; round++) {
    rollback(bench, 10 + bench.below(50), 40 + bench.below(150));
    if (bench.escalated) {
      tried++;
      bench.reset(2);
    }
  }
  std::printf("%u mismatches in %u escalated rounds\n", bench.mismatches, tried);
  if (tried < 5 || bench.mismatches != tried) bench.error("horizon with entries left");
  return bench.errors;
}

// breaks the full rule on purpose, run without the checkers
int test_overflow(Bench& bench) {
  bench.ignore_full = true;
  bench.ckpt_rate = 0.0;
  bench.event_rate = 1.0;
  bench.read_rate = 0.3;
  bench.irq_rate = 0.3;
  bench.debug_rate = 0.1;
  for (int round = 0; round < 10; round++) {
    rollback(bench, 10, 100 + bench.below(400));
    if (bench.escalated) bench.reset(2);
  }
  std::printf("%u replays refused after a lost entry, %u mismatches\n", bench.lost_starts, bench.mismatches);
  if (bench.lost_starts == 0 || bench.mismatches != bench.lost_starts) bench.error("lost entries not escalated");
  return bench.errors;
}

int test_ecc(Bench& bench) {
  bench.read_rate = 0.3;
  bench.irq_rate = 0.15;
  bench.ecc_singles = true;
  for (int round = 0; round < 30; round++) rollback(bench, 10 + bench.below(50), 40 + bench.below(150));
  std::printf("%u single errors injected, %u corrected\n", bench.singles, bench.corr_seen);
  if (bench.corr_seen != bench.singles || bench.singles == 0) bench.error("corrected error count");
  if (bench.uncorr_seen != 0) bench.error("uncorrectable report for single errors");

  bench.ecc_singles = false;
  bench.ecc_doubles = true;
  unsigned reported = 0;
  for (int round = 0; round < 30; round++) {
    const unsigned injected = bench.doubles;
    rollback(bench, 10 + bench.below(50), 40 + bench.below(150));
    if (bench.doubles != injected) {
      if (!bench.escalated) bench.error("uncorrectable entry not reported");
      reported++;
      bench.reset(2);
    }
  }
  if (reported == 0) bench.error("no double errors injected");
  return bench.errors;
}

// a replay start in the escalation cycle never activates the log
int test_stop_start(Bench& bench) {
  bench.read_rate = 0.3;
  bench.irq_rate = 0.15;
  bench.stop_at_start = true;
  for (int round = 0; round < 30; round++) {
    rollback(bench, 10 + bench.below(50), 40 + bench.below(150));
    run(bench, 50);
    if (!bench.escalated) bench.error("start not stopped");
    bench.reset(2);
  }
  std::printf("%u starts with entries to replay stopped\n", bench.start_stops);
  if (bench.start_stops == 0 || bench.replays != 0) bench.error("stopped starts not reached");
  return bench.errors;
}

// an escalation during replay ends it in the next cycle
int test_stop_replay(Bench& bench) {
  bench.read_rate = 0.3;
  bench.irq_rate = 0.15;
  for (int round = 0; round < 30; round++) {
    bench.stop_in_replay = 3 + bench.below(40);
    rollback(bench, 10 + bench.below(50), 40 + bench.below(150));
    run(bench, 50);
    if (bench.escalated) bench.reset(2);
  }
  std::printf("%u replays stopped while active\n", bench.replay_stops);
  if (bench.replay_stops == 0) bench.error("no replay stopped while active");
  return bench.errors;
}

int test_reset(Bench& bench) {
  bench.read_rate = 0.3;
  bench.irq_rate = 0.15;
  for (int round = 0; round < 30; round++) {
    run(bench, 20 + bench.below(200));
    if (round % 2 == 1) {
      // reset part way through a replay
      bench.request_boundary();
      run(bench, 100);
      bench.request_alarm();
      run(bench, 30 + bench.below(60));
    }
    bench.reset(1 + int(bench.below(3)));
    // events from the first cycle after reset are recorded
    bench.event_rate = 1.0;
    run(bench, 20);
    bench.event_rate = 0.6;
    rollback(bench, 10, 50);
  }
  return bench.errors;
}

int test_split(Bench& bench) {
  bench.active = false;
  bench.reset(2);
  bench.event_rate = 1.0;
  bench.read_rate = 0.3;
  bench.irq_rate = 0.3;
  run(bench, 3000);
  return bench.errors;
}

int test_random(Bench& bench) {
  bench.alarm_rate = 0.002;
  bench.ckpt_rate = 0.01;
  bench.drain_events = true;
  for (int round = 0; round < 10; round++) {
    bench.read_rate = 0.05 + 0.05 * bench.below(5);
    bench.irq_rate = 0.02 + 0.03 * bench.below(5);
    bench.event_rate = 0.3 + 0.1 * bench.below(8);
    run(bench, 5000);
    settle(bench, 4000);
  }
  std::printf("%u rollbacks, %u replays, %u entries replayed\n", bench.rollbacks, bench.replays,
              bench.replayed_entries);
  if (bench.ends != bench.replays + bench.horizon_starts) bench.error("replays did not all end");
  return bench.errors;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "--test=", 7)) test = argv[i] + 7;
    if (!std::strncmp(argv[i], "--seed=", 7)) seed = std::strtoull(argv[i] + 7, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  Bench bench(seed);
  bench.verbose = std::getenv("TB_VERBOSE") != nullptr;
  int errors = 0;
  if (test == "record") {
    errors = test_record(bench);
  } else if (test == "alarm") {
    errors = test_alarm(bench);
  } else if (test == "full") {
    errors = test_full(bench);
  } else if (test == "replay") {
    errors = test_replay(bench);
  } else if (test == "read_spacing") {
    errors = test_read_spacing(bench);
  } else if (test == "vpos") {
    errors = test_vpos(bench);
  } else if (test == "horizon_empty") {
    errors = test_horizon_empty(bench);
  } else if (test == "no_replay") {
    errors = test_no_replay(bench);
  } else if (test == "mismatch_read") {
    errors = test_mismatch(bench, kReadAtPlain);
  } else if (test == "mismatch_no_entry") {
    errors = test_mismatch(bench, kReadAfterLast);
  } else if (test == "mismatch_skip") {
    errors = test_mismatch(bench, kSkipTrap);
  } else if (test == "mismatch_skip_read") {
    errors = test_mismatch(bench, kSkipRead);
  } else if (test == "mismatch_cause") {
    errors = test_mismatch(bench, kWrongCause);
  } else if (test == "mismatch_horizon") {
    errors = test_mismatch_horizon(bench);
  } else if (test == "overflow") {
    errors = test_overflow(bench);
  } else if (test == "ecc") {
    errors = test_ecc(bench);
  } else if (test == "reset") {
    errors = test_reset(bench);
  } else if (test == "stop_start") {
    errors = test_stop_start(bench);
  } else if (test == "stop_replay") {
    errors = test_stop_replay(bench);
  } else if (test == "split") {
    errors = test_split(bench);
  } else if (test == "random") {
    errors = test_random(bench);
  } else {
    std::printf("ERROR unknown test %s\n", test.c_str());
    return 2;
  }
  std::printf("%s replay %s seed %llu, %llu cycles, %d errors\n", errors ? "FAIL" : "PASS", test.c_str(),
              (unsigned long long)seed, (unsigned long long)bench.cycle, errors);
  return errors ? 1 : 0;
}
