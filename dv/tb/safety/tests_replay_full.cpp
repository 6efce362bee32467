#include <algorithm>

#include "rollback_run.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);

namespace {

constexpr uint32_t kReads = 600;
constexpr size_t kHoldLevel = 63;
constexpr uint32_t kBranch = 0x00b2f363;      // bgeu t0, a1, 2f in the time-read loop
constexpr uint32_t kSecondRead = 0xc0102373;  // csrr t1, time
constexpr int kNoEvent = 1000;

// The branch after the time read is replaced by a second time read, so that the partner of the
// read that reaches the high-water mark drains in the freeze and takes the log to its hold level.
bool pair_reads(Bench &bench) {
  const ElfImage &image = program();
  uint32_t start = symbol("input_reads");
  for (const auto &segment : image.segments) {
    uint64_t base = segment.first;
    const std::vector<uint8_t> &bytes = segment.second;
    if (start < base || start >= base + bytes.size()) continue;
    for (uint64_t offset = start - base; offset + 4 <= bytes.size() && offset < start - base + 32; offset += 2) {
      uint32_t word = bytes[offset] | bytes[offset + 1] << 8 | bytes[offset + 2] << 16 | uint32_t(bytes[offset + 3]) << 24;
      if (word != kBranch) continue;
      uint32_t window = uint32_t(base + offset - kItcmBase);
      uint32_t low = window & ~3u;
      int shift = 8 * (window & 3u);
      uint8_t strobe = uint8_t(0xF << (window & 3u)) & 0xF;
      bool written = bench.write(low, kSecondRead << shift, strobe);
      if (shift) written = bench.write(low + 4, kSecondRead >> (32 - shift), uint8_t(0xF >> (4 - (window & 3u)))) && written;
      if (!written) fail("program: window write of the second time read answered PSLVERR");
      return written;
    }
  }
  fail("program: no bgeu t0, a1 in the first 32 bytes of input_reads");
  return false;
}

bool is_halt_request(const Recovery::Event &event) { return event.kind == Recovery::kDebug && event.cause == 3; }

// One run: the log filled to the level given, a flip before the high-water checkpoint is validated,
// replay of the full log, a debug request raised offset cycles from the cycle of the pilot run's
// replay end (none with kNoEvent), and a second flip once the recovery window has closed.
// Returns the replay end of the first rollback, counted from RUN.
uint64_t full_replay_run(Bench &bench, int offset, uint64_t end_from_run, size_t level = kHoldLevel) {
  char what[96];
  if (offset == kNoEvent)
    snprintf(what, sizeof what, "replay of %zu entries, no debug request", level);
  else
    snprintf(what, sizeof what, "replay of %zu entries, debug request %+d cycles from the replay end", level, offset);
  RollbackRun run(bench);
  bench.debug_req = 0;
  bool ok = run.start(kModeInputReads, [&] {
    bench.set_word(program(), "iterations", kReads);
    bench.check_write(reg(kCkptInterval), 4096, "CKPT_INTERVAL");
    pair_reads(bench);
    compare_safety_outputs(bench);
  });
  if (!ok) return 0;
  Recovery &model = run.model();

  // one debug entry before the reads, then the flip when the level is reached
  uint64_t first_debug = 0, flipped = 0;
  run.watch->on_retire = [&](uint64_t, const Recovery::Event &event) {
    if (event.input_read && !first_debug) bench.debug_req = 1;
    if (is_halt_request(event) && !first_debug) {
      first_debug = event.step;
      bench.debug_req = 0;
    }
  };
  bench.monitors.push_back([&] {
    if (flipped || !first_debug || model.replay_reserved() < level) return;
    if (run.flip_gpr(0, 26, 3)) flipped = bench.cycle();
  });
  if (!bench.run_until([&] { return !model.rollbacks().empty() || model.phase() == Recovery::kFailed; }, 60000,
                       "the first alarm at the hold level"))
    return 0;
  if (model.rollbacks().empty()) {
    fail("%s: the model escalated at the first alarm", what);
    return 0;
  }
  Recovery::RollbackResult first = model.rollbacks().back();
  note("%s: flip in cycle %lu, alarm in cycle %lu, %zu entries to replay from step %lu, horizon %lu", what, flipped,
       first.alarm_cycle, first.to_replay.size(), first.target_step, first.horizon);
  if (first.to_replay.size() != level)
    fail("%s: %zu entries to replay, expected %zu", what, first.to_replay.size(), level);

  // replay to the end of the log, and the debug request placed around its end
  uint64_t end = 0, asserted = 0, new_debug = 0, new_debug_cycle = 0;
  bool was_replay = false;
  bench.monitors.push_back([&] {
    bool replay = model.replay_active();
    if (was_replay && !replay && !end && model.rollbacks().size() == 1) end = bench.cycle();
    was_replay = replay;
    if (offset == kNoEvent || asserted || !end_from_run) return;
    if (bench.cycle() == bench.run_cycle() + end_from_run + offset) {
      bench.debug_req = 1;
      asserted = bench.cycle();
    }
  });
  run.watch->on_retire = [&](uint64_t cycle, const Recovery::Event &event) {
    if (!asserted || new_debug || !is_halt_request(event) || model.replay_active()) return;
    new_debug = event.step;
    new_debug_cycle = cycle;
    bench.debug_req = 0;
  };
  if (!run.wait_first_retirement()) return 0;
  if (!bench.run_until([&] { return end || bench.safe_state_seen(); }, 5000, "the end of the first replay")) return 0;
  if (bench.safe_state_seen()) {
    fail("%s: safe_state in cycle %lu during the first replay", what, bench.safe_state_cycle());
    return 0;
  }
  uint64_t end_now = end - bench.run_cycle();
  if (end_from_run && end_now != end_from_run)
    note("%s: replay ended %lu cycles after RUN, the pilot run ended it after %lu", what, end_now, end_from_run);

  // the recovery window closes with the past-horizon checkpoint, and the debug entry is taken
  if (!bench.run_until([&] { return (!model.window_open() && (offset == kNoEvent || new_debug)) || bench.safe_state_seen(); },
                       5000, "the past-horizon checkpoint and the debug entry"))
    return end_now;
  if (bench.safe_state_seen()) {
    fail("%s: safe_state in cycle %lu after the first replay", what, bench.safe_state_cycle());
    return end_now;
  }
  if (offset != kNoEvent)
    note("%s: replay end in cycle %lu, debug request from cycle %lu, debug entry at step %lu in cycle %lu", what, end,
         asserted, new_debug, new_debug_cycle);
  run.expect_recovered(what);
  bench.run(30);

  // second flip, rolled back to the past-horizon checkpoint or a later one
  size_t before = model.rollbacks().size();
  if (!run.alarm()) return end_now;
  if (model.rollbacks().size() == before) {
    fail("%s: the model escalated at the second alarm, rule %d", what,
         model.escalations().empty() ? 0 : model.escalations()[0].rule);
    return end_now;
  }
  Recovery::RollbackResult second = model.rollbacks().back();
  bool carries = false;
  for (const Recovery::ReplayEntry &entry : second.to_replay)
    carries |= entry.kind == Recovery::kDebug && entry.step == new_debug;
  note("%s: second alarm in cycle %lu, %zu entries to replay from step %lu%s", what, second.alarm_cycle,
       second.to_replay.size(), second.target_step, carries ? ", the new debug entry among them" : "");

  // every replayed event at the step count of its entry
  std::vector<std::pair<uint64_t, int>> taken;
  run.watch->on_retire = [&](uint64_t, const Recovery::Event &event) {
    if (run.watch->resumes.empty() || run.watch->resumes.back() < second.alarm_cycle) return;
    if (event.step >= second.horizon) return;
    if (event.input_read) taken.push_back({event.step, Recovery::kRetire});
    if (event.kind == Recovery::kInterrupt || is_halt_request(event)) taken.push_back({event.step, event.kind});
  };
  if (!run.wait_first_retirement()) return end_now;
  bench.run_until([&] { return !model.replay_active() || bench.safe_state_seen(); }, 5000, "the end of the second replay");
  bench.run(10);
  run.watch->on_retire = nullptr;
  run.expect_recovered(what);
  for (size_t i = 0; i < second.to_replay.size(); i++) {
    const Recovery::ReplayEntry &entry = second.to_replay[i];
    if (i >= taken.size()) {
      fail("%s: %zu of %zu replayed events retired, the entry at step %lu was not taken", what, taken.size(),
           second.to_replay.size(), entry.step);
      break;
    }
    if (taken[i].first != entry.step || taken[i].second != entry.kind) {
      fail("%s: replayed event %zu of kind %d taken at step %lu, recorded as kind %d at step %lu", what, i,
           taken[i].second, taken[i].first, entry.kind, entry.step);
      break;
    }
  }

  bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 400000, "the end of the program");
  if (bench.safe_state_seen()) fail("%s: safe_state in cycle %lu", what, bench.safe_state_cycle());
  if (bench.axi().end_code()) fail("%s: program ended with code 0x%lx", what, bench.axi().end_code());
  uint32_t debug_runs = read_dtcm(bench, "cw_debug_count");
  uint32_t expected = offset == kNoEvent ? 1 : 2;
  if (debug_runs != expected) fail("%s: the debug handler ran %u times, expected %u", what, debug_runs, expected);
  run.watch->finish(what);
  return end_now;
}

// A pilot run finds the cycle of the replay end. The new event is then placed from a few cycles
// before it, when the request waits for the end of replay, to past the validation of the
// past-horizon checkpoint. With the flip one entry short of the hold level, the horizon falls
// between the two reads of a pair, so the second read retires as the first event after the
// replay end.
void replay_full(Bench &bench) {
  full_replay_run(bench, kNoEvent, 0, kHoldLevel - 1);
  uint64_t end = full_replay_run(bench, kNoEvent, 0);
  if (!end) return;
  for (int offset = -2; offset <= 14; offset++) full_replay_run(bench, offset, end);
}

}  // namespace

Register rb_replay_full("rb_replay_full", replay_full, 3000000);
