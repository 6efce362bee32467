#include <algorithm>

#include "rollback_run.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);

namespace {

constexpr uint32_t kIterations = 2000;
constexpr int kEntryWidth = 13 + 64;

uint32_t bit(int source) { return 1u << source; }

// Every DTCM store or AMO of the main core becomes an undo entry of the model in the cycle it is
// accepted. Its old data plays no part in the timing, so the entry carries none.
struct StoreFeed {
  Bench &bench;
  const Probe *valid = nullptr, *ready = nullptr, *write = nullptr, *amo = nullptr, *address = nullptr;
  uint64_t last = 0, gap = 0;

  explicit StoreFeed(Bench &bench) : bench(bench) {}

  bool find() {
    valid = bench.core_signal(0, "dmem_req_valid");
    ready = bench.core_signal(0, "dmem_req_ready");
    write = bench.core_signal(0, "dmem_req_write");
    amo = bench.core_signal(0, "dmem_req_amo");
    address = bench.core_signal(0, "dmem_req_addr");
    return valid && ready && write && amo && address;
  }

  void sample() {
    Recovery *model = bench.model().recovery();
    if (bench.functional_in_reset() || !model) return;
    if (!bench.value(valid) || !bench.value(ready)) return;
    if (!bench.value(write) && !bench.value(amo)) return;
    uint32_t word = uint32_t(bench.value(address)) & ~7u;
    if (word < kDtcmBase || word >= kDtcmBase + kTcmBytes) return;
    model->store(bench.cycle(), word, 0);
    gap = bench.cycle() - last;
    last = bench.cycle();
  }
};

// rows of the undo log storage, each holding a word address and its old data
std::vector<size_t> undo_rows(const DesignState &state) {
  std::vector<size_t> rows;
  for (size_t i : state.arrays_of_depth(256))
    if (state.words[i].width >= kEntryWidth) rows.push_back(i);
  return rows;
}

// An uncorrectable undo entry escalates by rule 3 four cycles after the unwind reads it. The unwind
// reads its first entry five cycles after the flush and one entry a cycle from there, so the safe
// state comes in the cycle that the model predicts from the flush and the entry's place.
// The entry is found in the log storage as the row written after a store with no other store in
// the six cycles before it.
void undo_timing_case(Bench &bench, size_t newer, const char *what) {
  RollbackRun run(bench);
  StoreFeed feed(bench);
  if (!feed.find()) return;
  bool ok = run.start(kModeRecover, [&] {
    bench.set_word(program(), "iterations", kIterations);
    bench.check_write(reg(kCkptInterval), 1024, "CKPT_INTERVAL");
    run.model().set_performed_stores(true);
    compare_safety_outputs(bench);
    bench.monitors.insert(bench.monitors.begin(), [&feed] { feed.sample(); });
  });
  if (!ok) return;
  run.state.collect();
  std::vector<size_t> rows = undo_rows(run.state);
  if (rows.empty()) {
    fail("vpi: no array of 256 words of at least %d bits found for the undo log", kEntryWidth);
    return;
  }
  if (!bench.run_until([&] { return run.model().checkpoint_count() >= 2; }, 200000, "two checkpoints")) return;

  // A store after a quiet stretch, then the one row that changes within eight cycles. The entry
  // must stay live until the alarm, so a tap before the flip starts the search again.
  size_t index = 0, row = run.state.words.size();
  bool tapped = true;
  run.watch->on_tap = [&](uint64_t) { tapped = true; };
  for (int attempt = 0; attempt < 200 && tapped; attempt++) {
    tapped = false;
    row = run.state.words.size();
    uint64_t previous = feed.last;
    if (!bench.run_until([&] { return feed.last != previous && feed.gap >= 7; }, 5000, "a store after a quiet stretch"))
      return;
    index = run.model().undo_appended() - 1;
    DesignState::Snapshot before = run.state.snapshot(rows);
    for (int cycle = 0; cycle < 8; cycle++) {
      bench.run(1);
      std::vector<size_t> changed = changed_words(before, run.state.snapshot(rows), rows);
      if (changed.empty()) continue;
      if (changed.size() == 1) row = changed[0];
      break;
    }
    if (row == run.state.words.size()) {
      fail("vpi: no undo row written alone after the store in cycle %lu", feed.last);
      return;
    }
    if (!bench.run_until([&] { return run.model().undo_appended() > index + newer || tapped; }, 2000,
                         "newer undo entries"))
      return;
    tapped = tapped || run.model().tap_pending();
  }
  if (tapped) {
    fail("%s: a checkpoint came between every entry found and the flip", what);
    return;
  }
  size_t age = run.model().undo_appended() - 1 - index;
  note("%s: double error in %s[%zu], %zu entries newer", what, run.state.words[row].name.c_str(),
       run.state.words[row].row, age);
  run.state.flip(row, 0);
  run.state.flip(row, 1);
  bench.top()->eval();
  bench.set_flipped({"u_recovery_formal_chk.a_unwind_steady", "u_recovery_formal_chk.a_unwind_all"},
                    "the entry is dropped, so the write after the one before it is missing until the "
                    "escalation shows, and the unwind ends one write short when the entry is the oldest");
  run.model().flip_undo(age, 2);
  if (!run.alarm()) return;
  if (run.model().rollbacks().empty()) {
    fail("%s: the model escalated at the alarm instead of rolling back", what);
    return;
  }
  uint64_t alarm = run.alarm_cycle();

  if (!bench.run_until([&] { return !run.watch->flushes.empty() && run.watch->flushes.back() >= alarm; }, 20,
                       "the flush of the main core"))
    return;
  uint64_t flush = run.watch->flushes.back();
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != 3) {
    fail("%s: the model escalates by rule %d, expected rule 3", what, escalations.empty() ? 0 : escalations[0].rule);
    return;
  }
  uint64_t predicted = escalations[0].cycle;
  note("%s: alarm in cycle %lu, flush in cycle %lu, entry %zu of %zu to unwind, rule 3 predicted in cycle %lu", what,
       alarm, flush, rollback.applied_max, rollback.unwound.size(), predicted);
  if (predicted != Recovery::unwind_start(rollback) + rollback.applied_max + Recovery::kUndoCheckDelay)
    fail("%s: rule 3 predicted in cycle %lu, not nine cycles after the flush plus %zu", what, predicted,
         rollback.applied_max);

  // safe_state and the fault bits in the cycle after the escalation
  if (!bench.run_until([&] { return bench.safe_state_seen(); }, 400, "the escalation")) return;
  if (bench.safe_state_cycle() != bench.model().safe_state_cycle())
    fail("%s: safe_state in cycle %lu, the model predicts cycle %lu (flush in cycle %lu, entry %zu)", what,
         bench.safe_state_cycle(), bench.model().safe_state_cycle(), flush, rollback.applied_max);
  if (!bench.top()->safe_state) fail("%s: safe_state low again in cycle %lu", what, bench.cycle());
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultLogUncorr) | bit(cw_tlm::kFaultAlarm), what);
  bench.check_read(reg(kFaultFirst), what);
  bench.check_read(reg(kAlarmCount), what);
  bench.check_read(reg(kRollbackCount), what);
  uint32_t status = bench.read(reg(kStatus));
  if (status & (1u << kStatusReplay)) fail("%s: STATUS 0x%08x with REPLAY set", what, status);
  if (bench.top()->err_pin) fail("%s: err_pin high in the safe state", what);
  run.watch->finish(what);
}

void undo_timing_near(Bench &bench) { undo_timing_case(bench, 2, "uncorrectable undo entry near the newest"); }
void undo_timing_deep(Bench &bench) { undo_timing_case(bench, 14, "uncorrectable undo entry deep in the log"); }

}  // namespace

Register rb_model_undo_near("rb_model_undo_near", undo_timing_near, 600000);
Register rb_model_undo_deep("rb_model_undo_deep", undo_timing_deep, 600000);
