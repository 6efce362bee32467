#pragma once

#include <cstdint>

// rollback sequencing as the recovery chapter states it: horizon, recovery time, cycle limit,
// recovery window and the interrupted-rollback flag
namespace rb {

const int kArchWords = 58;
const int kLimit = 400;

// what the main core waits for in one cycle of the rollback
struct Wait {
  bool halted = true;
  bool rsp = false;
  bool wfi = false;
  bool replay = false;
};

// after the resume, a device access waiting for a bus response and a wfi waiting once replay has
// ended are left out of the recovery time
inline bool outside_event(const Wait& w) { return !w.halted && (w.rsp || (w.wfi && !w.replay)); }

enum class Phase { kIdle, kRollback, kWindow, kStopped };

class Model {
 public:
  Phase phase = Phase::kIdle;
  uint64_t horizon_live = 0;
  uint64_t horizon = 0;
  uint64_t alarm_cycle = 0;
  int counted = 0;
  bool open = false;

  // expected reports of the cycle after step()
  bool start = false;
  bool recovered = false;
  int recovery_time = 0;
  bool window = false;
  bool limit = false;

  void reset() {
    phase = Phase::kIdle;
    horizon_live = 0;
    horizon = 0;
    counted = 0;
  }

  void por_reset() {
    reset();
    open = false;
  }

  // one cycle of inputs: the verified event, the alarm, what the main core waits for, the first
  // retirement, whether the gate record is armed, and a validation with its step count
  void step(uint64_t cycle, bool active, bool vfy, uint64_t vfy_step, bool alarm, const Wait& core,
            bool retire, bool armed, bool valid, uint64_t valid_step) {
    start = false;
    recovered = false;
    window = false;
    limit = false;
    switch (phase) {
      case Phase::kIdle:
        if (active && alarm) {
          start = true;
          phase = Phase::kRollback;
          horizon = horizon_live;
          alarm_cycle = cycle;
          counted = 0;
          open = true;
        }
        break;
      case Phase::kRollback: {
        bool wait = outside_event(core);
        if (!wait) counted++;
        if (!wait && counted > kLimit) {
          limit = true;
          phase = Phase::kStopped;
        } else if (alarm) {
          window = true;
          phase = Phase::kStopped;
        } else if (retire && armed) {
          // the first event after the resume must be the recorded access
          phase = Phase::kStopped;
        } else if (retire) {
          recovered = true;
          recovery_time = counted;
          phase = Phase::kWindow;
          open = false;
        }
        break;
      }
      case Phase::kWindow:
        if (alarm) {
          window = true;
          phase = Phase::kStopped;
        } else if (valid && valid_step >= horizon) {
          phase = Phase::kIdle;
        }
        break;
      case Phase::kStopped:
        break;
    }
    if (vfy && !alarm) horizon_live = vfy_step + 1;
  }

  // a functional reset reports when it finds the flag set, and clears it
  bool quiesce() {
    bool report = open;
    open = false;
    return report;
  }
};

// The escalation cycle of the cycle limit for a rollback whose cores stay halted. From that cycle
// the sequence issues nothing more, and a replay start presented in it is ignored.
inline uint64_t limit_cycle(uint64_t alarm_cycle) {
  Model model;
  Wait halted;
  uint64_t cycle = alarm_cycle;
  model.step(cycle, true, false, 0, true, halted, false, false, false, 0);
  while (!model.limit && cycle < alarm_cycle + 2 * kLimit) {
    cycle++;
    model.step(cycle, true, false, 0, false, halted, false, false, false, 0);
  }
  return cycle;
}

}  // namespace rb
