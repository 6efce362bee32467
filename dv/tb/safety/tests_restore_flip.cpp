#include "rollback_run.h"

using namespace cw_tlm;

namespace {

constexpr int kRestoredGpr = 8;
constexpr int kFlippedBit = 3;

// The restore port writes the decoded word into the core's register in the restore cycle, so the
// register just written is the first place that no code covers. A bit of x8 is flipped in one
// core in the cycle after its restore write, before that core resumes. The state signature
// shows it once the comparators are armed again, inside the recovery window (rule 1).
void restore_flip(Bench &bench, int core) {
  const char *what = core ? "restore word flipped in the checker core" : "restore word flipped in the main core";
  RollbackRun run(bench);
  if (!run.start(kModeRecover)) return;
  const Probe *valid = bench.core_signal(core, "restore_valid");
  const Probe *index = bench.core_signal(core, "restore_index");
  const Probe *data = bench.core_signal(core, "restore_data");
  const Probe *halt = bench.core_signal(core, "ctl_halt");
  const Probe *gpr = bench.core_signal(core, ("u_regfile.rf_gpr[" + std::to_string(kRestoredGpr) + "]").c_str());
  if (!valid || !index || !data || !halt || !gpr) return;
  if (!bench.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints")) return;
  bench.run(200);

  // restore write seen before the edge, flip in the next cycle, resume when the halt drops
  uint64_t written = 0, flipped = 0, rewritten = 0, resumed = 0;
  uint64_t restored = 0;
  bool halted = false;
  bench.monitors.push_back([&] {
    bool now_halted = bench.value(halt);
    if (flipped && halted && !now_halted && !resumed) resumed = bench.cycle();
    halted = now_halted;
    bool write = bench.value(valid) && bench.value(index) == kRestoredGpr;
    if (write && flipped) rewritten = bench.cycle();
    if (!written || flipped) {
      if (write && !run.model().rollbacks().empty()) {
        written = bench.cycle();
        restored = bench.value(data);
      }
      return;
    }
    if (bench.value(gpr) != restored)
      fail("%s: x%d holds 0x%lx after its restore write of 0x%lx", what, kRestoredGpr, bench.value(gpr), restored);
    if (run.flip_gpr(core, kRestoredGpr, kFlippedBit)) flipped = bench.cycle();
  });

  if (!run.alarm()) return;
  uint64_t alarm = run.alarm_cycle();
  if (!bench.run_until([&] { return resumed || bench.safe_state_seen(); }, 2000, "the resume of the flipped core"))
    return;
  if (!flipped) {
    fail("%s: no restore write of x%d before the resume", what, kRestoredGpr);
    return;
  }
  note("%s: alarm in cycle %lu, restore write of x%d in cycle %lu, flip in cycle %lu, resume in cycle %lu", what,
       alarm, kRestoredGpr, written, flipped, resumed);
  if (!resumed || resumed <= flipped) fail("%s: the core resumed in cycle %lu, not after the flip", what, resumed);

  bench.run_until([&] { return bench.safe_state_seen(); }, 1000, "the escalation");
  if (rewritten) fail("%s: x%d written again by the restore in cycle %lu", what, kRestoredGpr, rewritten);
  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != 1) {
    fail("%s: the model escalates by rule %d, expected rule 1", what, escalations.empty() ? 0 : escalations[0].rule);
  } else {
    uint64_t second = bench.model().alarm_cycle();
    note("%s: divergence on %s, second alarm in cycle %lu", what, bench.divergence_signal().c_str(), second);
    if (bench.safe_state_seen() && (bench.safe_state_cycle() < second + 1 || bench.safe_state_cycle() > second + 2))
      fail("%s: safe_state in cycle %lu, expected in cycles %lu to %lu", what, bench.safe_state_cycle(), second + 1,
           second + 2);
  }
  run.expect_escalation((1u << cw_tlm::kFaultEscalated) | (1u << cw_tlm::kFaultRbWindow), what);
}

void restore_flip_main(Bench &bench) { restore_flip(bench, 0); }
void restore_flip_checker(Bench &bench) { restore_flip(bench, 1); }

Register rb_restore_flip_main("rb_restore_flip_main", restore_flip_main, 400000);
Register rb_restore_flip_checker("rb_restore_flip_checker", restore_flip_checker, 400000);

}  // namespace
