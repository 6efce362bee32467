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

// storage word by the end of its hierarchical name, or the number of words
size_t word_named(const DesignState &state, const std::string &end) {
  for (size_t i = 0; i < state.words.size(); i++) {
    const std::string &name = state.words[i].name;
    if (name.size() >= end.size() && name.compare(name.size() - end.size(), end.size(), end) == 0) return i;
  }
  return state.words.size();
}

// safe_state, the model's escalation and the fault registers after an escalation that the model
// places in a known cycle
void expect_exact(RollbackRun &run, int rule, uint64_t predicted, const char *what) {
  Bench &bench = run.bench;
  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != rule) {
    fail("%s: the model escalates by rule %d, expected rule %d", what, escalations.empty() ? 0 : escalations[0].rule,
         rule);
    return;
  }
  if (escalations[0].cycle != predicted)
    fail("%s: the model places rule %d in cycle %lu, the rule gives %lu", what, rule, escalations[0].cycle, predicted);
  if (!bench.run_until([&] { return bench.safe_state_seen(); }, 600, "the escalation")) return;
  if (bench.safe_state_cycle() != bench.model().safe_state_cycle())
    fail("%s: safe_state in cycle %lu, the model predicts cycle %lu", what, bench.safe_state_cycle(),
         bench.model().safe_state_cycle());
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultLogUncorr) | bit(cw_tlm::kFaultAlarm), what);
  bench.check_read(reg(kFaultFirst), what);
  bench.check_read(reg(kRollbackCount), what);
  run.watch->finish(what);
}

// Two bits of one word of the target's CSR buffer. The restore reads word i of its order five cycles
// after the flush plus i, and the check result follows two cycles later, so the escalation cycle
// depends on the word alone and not on the unwind beside it.
void restore_timing_case(Bench &bench, int tap_word, const char *what) {
  RollbackRun run(bench);
  bool ok = run.start(kModeRecover, [&] {
    bench.set_word(program(), "iterations", kIterations);
    bench.check_write(reg(kCkptInterval), 1024, "CKPT_INTERVAL");
  });
  if (!ok) return;
  run.state.collect();
  size_t newest = word_named(run.state, "u_ckpt.newest_q");
  size_t buffers[2] = {word_named(run.state, "g_buffer[0].codes_q"), word_named(run.state, "g_buffer[1].codes_q")};
  size_t none = run.state.words.size();
  if (newest == none || buffers[0] == none || buffers[1] == none) {
    fail("vpi: checkpoint buffer storage or its newest flag not found");
    return;
  }
  int kept = run.state.words[buffers[0]].width / 27;
  if (!bench.run_until([&] { return run.model().checkpoint_count() >= 2 && !run.model().tap_pending(); }, 200000,
                       "two checkpoints"))
    return;
  bench.run_until([&] { return !run.model().tap_pending() && bench.cycle() > run.model().last_validation() + 40; }, 5000,
                  "a quiet stretch after a validation");

  size_t target = buffers[run.state.read(newest)[0] & 1];
  int word = tap_word == 0 ? 0 : 31 + tap_word;
  note("%s: two bits flipped in tap word %d of %s, restore word %d", what, tap_word, run.state.words[target].name.c_str(),
       word);
  bench.set_flipped({"u_recovery_formal_chk.a_restore_word"},
                    "it compares the restored codeword with one coded from the checker's copy of the tap");
  run.state.flip(target, tap_word * kept);
  run.state.flip(target, tap_word * kept + 1);
  bench.top()->eval();
  run.model().flip_buffer(true, 2, word);
  size_t taps = run.watch->taps.size();
  if (!run.alarm()) return;
  if (run.watch->taps.size() != taps || run.model().rollbacks().empty()) {
    fail("%s: a checkpoint came between the flip and the alarm", what);
    return;
  }
  uint64_t alarm = run.alarm_cycle();
  if (!bench.run_until([&] { return !run.watch->flushes.empty() && run.watch->flushes.back() >= alarm; }, 20,
                       "the flush of the main core"))
    return;
  uint64_t flush = run.watch->flushes.back();
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  note("%s: alarm in cycle %lu, flush in cycle %lu, %zu entries to unwind", what, alarm, flush, rollback.unwound.size());
  expect_exact(run, 6, Recovery::unwind_start(rollback) + word + Recovery::kRestoreCheckDelay, what);
}

void restore_timing_pc(Bench &bench) { restore_timing_case(bench, 0, "uncorrectable pc word of the target"); }
void restore_timing_last(Bench &bench) { restore_timing_case(bench, 26, "uncorrectable last restore word of the target"); }

// Two bits of a replay entry several places after the target's position. The replayer reads ahead
// of the core by its two slots and its queue of two, so with input reads only, entry j is read in the
// cycle after entry j - 3 is consumed, and its check result is reported three cycles later.
void replay_timing_case(Bench &bench, size_t place, const char *what) {
  RollbackRun run(bench);
  bool ok = run.start(kModeRecover, [&] {
    bench.set_word(program(), "iterations", kIterations);
    bench.check_write(reg(kCkptInterval), 4096, "CKPT_INTERVAL");
  });
  if (!ok) return;
  run.state.collect();
  std::vector<size_t> rows;
  for (size_t i : run.state.arrays_of_depth(64))
    if (run.state.words[i].name.find("u_replay.u_ram") != std::string::npos && run.state.words[i].width >= 2 * 72)
      rows.push_back(i);
  if (rows.size() != 64) {
    fail("vpi: %zu rows of replay log storage found, expected 64", rows.size());
    return;
  }
  if (!bench.run_until([&] { return run.model().checkpoint_count() >= 2; }, 200000, "two checkpoints")) return;
  if (!bench.run_until([&] { return !run.model().tap_pending() && run.model().replay_log_size() >= place + 4; }, 20000,
                       "replay entries after a validation"))
    return;

  // the row by the entry's step count, which fills its low bits
  size_t index = run.model().replay_appended() - run.model().replay_log_size() + place;
  size_t age = run.model().replay_appended() - 1 - index;
  Recovery::ReplayEntry entry;
  run.model().replay_entry(index, entry);
  size_t row = rows.size();
  for (size_t i : rows) {
    std::vector<uint32_t> data = run.state.read(i);
    if ((uint64_t(data[0]) | uint64_t(data[1]) << 32) == entry.step) row = i;
  }
  if (row == rows.size()) {
    fail("vpi: no replay log row holds step %lu", entry.step);
    return;
  }
  note("%s: two bits flipped in %s[%zu], entry %zu after the target's position", what, run.state.words[row].name.c_str(),
       run.state.words[row].row, place);
  run.state.flip(row, 0);
  run.state.flip(row, 1);
  bench.top()->eval();
  run.model().flip_replay(age, 2);
  if (!run.alarm()) return;
  if (run.model().rollbacks().empty()) {
    fail("%s: the model escalated at the alarm instead of rolling back", what);
    return;
  }
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  if (rollback.to_replay.size() <= place || rollback.to_replay[place].flipped != 2) {
    fail("%s: the flipped entry is not entry %zu of the %zu to replay", what, place, rollback.to_replay.size());
    return;
  }
  for (const Recovery::ReplayEntry &entry : rollback.to_replay)
    if (entry.kind != Recovery::kRetire) {
      fail("%s: the entries to replay are not all input reads", what);
      return;
    }

  // the consumption of entry place - 3 after the flush
  uint64_t consumed = 0;
  if (place >= 3) {
    uint64_t step = rollback.to_replay[place - 3].step;
    uint64_t after = rollback.alarm_cycle;
    run.watch->on_retire = [&consumed, step, after](uint64_t cycle, const Recovery::Event &event) {
      if (event.step == step && event.input_read && cycle > after + 8)
        consumed = cycle;
    };
  }
  if (!bench.run_until([&] { return !run.model().escalations().empty() || bench.safe_state_seen(); }, 2000,
                       "the escalation"))
    return;
  uint64_t rewind = Recovery::arm_cycle(rollback);
  note("%s: alarm in cycle %lu, flush in cycle %lu, rewind in cycle %lu, %zu entries to replay, three entries "
       "earlier consumed in cycle %lu",
       what, rollback.alarm_cycle, rollback.flush_cycle, rewind, rollback.to_replay.size(), consumed);
  uint64_t read = place == 0 ? rewind : place == 1 ? rewind + 1 : consumed + 1;
  if (place == 2 || (place >= 3 && !consumed)) {
    fail("%s: no read cycle known for entry %zu", what, place);
    return;
  }
  expect_exact(run, 4, read + Recovery::kReplayCheckDelay, what);
}

void replay_timing_first(Bench &bench) { replay_timing_case(bench, 0, "uncorrectable first replay entry"); }
void replay_timing_deep(Bench &bench) { replay_timing_case(bench, 8, "uncorrectable replay entry deep in the log"); }

}  // namespace

Register rb_model_undo_near("rb_model_undo_near", undo_timing_near, 600000);
Register rb_model_undo_deep("rb_model_undo_deep", undo_timing_deep, 600000);
Register rb_model_restore_pc("rb_model_restore_pc", restore_timing_pc, 600000);
Register rb_model_restore_last("rb_model_restore_last", restore_timing_last, 600000);
Register rb_model_replay_first("rb_model_replay_first", replay_timing_first, 600000);
Register rb_model_replay_deep("rb_model_replay_deep", replay_timing_deep, 600000);
