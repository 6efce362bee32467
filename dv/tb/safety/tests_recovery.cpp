#include <algorithm>
#include <cstdlib>

#include "recovery_watch.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);

namespace {

constexpr uint32_t kIterations = 600;
constexpr uint32_t kReactCycles = 3000;
constexpr uint32_t kStatusRollback = 1u << 3;
constexpr uint32_t kStatusReplay = 1u << 4;
constexpr uint32_t kStatusSelftestBusy = 1u << 6;

uint32_t bit(int source) { return 1u << source; }

// reads of one register with setup cycles from the model's point of view
bool check_at(Bench &bench, uint32_t offset, uint64_t setup, uint32_t ignore, const char *what) {
  Bench::Result result = bench.access(false, reg(offset), 0, 0xF, setup);
  bool ok = result.error == result.expected_error && (result.data & ~ignore) == (result.expected_data & ~ignore);
  if (!ok)
    fail("%s: read of offset 0x%03x in cycle %lu gave 0x%08x, the model expects 0x%08x", what, offset, result.setup,
         result.data, result.expected_data);
  return ok;
}

// a rollback run of the recovery program with the model fed from the main core
struct Run {
  Bench &bench;
  std::unique_ptr<RecoveryWatch> watch;
  DesignState state;
  std::vector<size_t> tcm_words;
  std::map<uint64_t, DesignState::Snapshot> dtcm_at_step;
  uint64_t snapshot_at = 0, snapshot_step = 0;
  bool check_dtcm = false;
  int dtcm_checks = 0;

  explicit Run(Bench &bench) : bench(bench) {}

  Recovery &model() { return *bench.model().recovery(); }

  // power-on, program load and RUN, with the model and the divergence feed attached
  bool start(ProgramMode mode, uint32_t iterations = kIterations, const std::function<void()> &before_run = nullptr) {
    bench.track_divergence(false);
    bench.power_on();
    bench.clear_divergence();
    if (!bench.model().recovery()) {
      fail("the design has no rollback path, so an alarm cannot roll back");
      return false;
    }
    watch.reset(new RecoveryWatch(bench));
    if (!watch->ready()) return false;
    auto fed = std::make_shared<bool>(false);
    bench.monitors.push_back([this, fed] {
      if (!bench.diverged()) {
        *fed = false;
        return;
      }
      if (*fed) return;
      *fed = true;
      bench.model().divergence(unsigned(bench.cycle() - bench.divergence_cycle()));
    });
    if (check_dtcm) watch_dtcm();
    bool ok = boot_program(bench, mode, [&] {
      bench.set_word(program(), "iterations", iterations);
      bench.check_write(reg(kFaultIrqEn), 2, "setup");
      bench.check_write(reg(cw_tlm::kReactTimeout), kReactCycles, "setup");
      bench.check_write(reg(kCkptInterval), 256, "setup");
      if (before_run) before_run();
    });
    if (check_dtcm) dtcm_at_step[0] = state.snapshot(tcm_words);
    bench.track_divergence(true);
    return ok;
  }

  // DTCM storage at every tap, compared with the storage at the resume after each rollback
  void watch_dtcm() {
    state.collect();
    for (size_t i = 0; i < state.words.size(); i++)
      if (state.words[i].depth >= 1024) tcm_words.push_back(i);
    if (tcm_words.empty()) fail("vpi: no TCM storage found for the DTCM check");
    watch->on_tap = [this](uint64_t cycle) {
      snapshot_at = cycle + 2;
      snapshot_step = model().next_step();
    };
    bench.monitors.push_back([this] {
      if (snapshot_at && bench.cycle() == snapshot_at) {
        dtcm_at_step[snapshot_step] = state.snapshot(tcm_words);
        snapshot_at = 0;
        while (dtcm_at_step.size() > 4) dtcm_at_step.erase(dtcm_at_step.begin());
      }
    });
    watch->on_resume = [this](uint64_t cycle) {
      if (model().rollbacks().empty()) return;
      uint64_t target = model().rollbacks().back().target_step;
      auto it = dtcm_at_step.find(target);
      if (it == dtcm_at_step.end()) {
        fail("DTCM check: no storage snapshot for the target at step %lu", target);
        return;
      }
      DesignState::Snapshot now = state.snapshot(tcm_words);
      std::vector<size_t> differ = changed_words(it->second, now, tcm_words);
      dtcm_checks++;
      if (!differ.empty())
        fail("DTCM at the resume in cycle %lu differs from the checkpoint at step %lu in %zu words, first %s[%zu]",
             cycle, target, differ.size(), state.words[differ[0]].name.c_str(), state.words[differ[0]].row);
    };
  }

  bool run_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
    return bench.run_until(done, limit, what);
  }

  // one bit of a main core register, which the state signature shows in the next cycle
  bool flip_core(int core = 0, int pick = 5) {
    std::vector<Probe> &state = bench.probes().state[core];
    int seen = 0;
    for (size_t i = 0; i < state.size(); i++) {
      if (state[i].name.find("regfile") == std::string::npos || state[i].width != 64) continue;
      if (seen++ < pick) continue;
      bench.set_flipped();
      bench.probes().flip(core, i, 3);
      bench.top()->eval();
      return true;
    }
    fail("vpi: no 64-bit register file word found in core %d", core);
    return false;
  }

  // flip, read FAULT_STATUS in the cycle after the alarm, then wait for the model to take the alarm
  bool alarm(int pick = 5) {
    size_t before = model().rollbacks().size();
    if (!flip_core(0, pick)) return false;
    if (!run_until([&] { return bench.diverged(); }, 20, "a divergent output after the flip")) return false;
    check_at(bench, kFaultStatus, bench.divergence_cycle() + 5, 0, "FAULT_STATUS in the cycle after the alarm");
    return run_until([&] { return model().rollbacks().size() > before || model().phase() == Recovery::kFailed; }, 40,
                     "the alarm after the flip");
  }

  uint64_t alarm_cycle() { return model().rollbacks().back().alarm_cycle; }
  bool wait_first_retirement() {
    if (model().rollbacks().empty()) return false;
    return run_until([&] { return model().rollbacks().back().first_retire_cycle || model().phase() == Recovery::kFailed; },
                     2000, "the first retirement after the rollback");
  }

  // FAULT_STATUS must hold the wanted bits and equal the model
  void expect_escalation(uint32_t wanted, const char *what, uint64_t earliest, uint64_t latest) {
    bench.run(20);
    if (!bench.safe_state_seen()) {
      fail("%s: no safe_state", what);
    } else if (bench.safe_state_cycle() < earliest || bench.safe_state_cycle() > latest) {
      fail("%s: safe_state in cycle %lu, expected in cycles %lu to %lu", what, bench.safe_state_cycle(), earliest,
           latest);
    }
    uint32_t status = bench.read(reg(kFaultStatus));
    if ((status & wanted) != wanted)
      fail("%s: FAULT_STATUS 0x%05x lacks 0x%05x", what, status, wanted & ~status);
    bench.check_read(reg(kFaultStatus), what);
    bench.check_read(reg(kFaultFirst), what);
    if (!(bench.read(reg(kStatus)) & (1u << 5))) fail("%s: STATUS.SAFE_STATE clear", what);
    uint64_t retired = watch->last_retire;
    bench.run(200);
    if (watch->last_retire > std::max(retired, bench.safe_state_cycle() + 10))
      fail("%s: main core retired in cycle %lu, safe_state since %lu", what, watch->last_retire,
           bench.safe_state_cycle());
    watch->finish(what);
  }
};

// final DTCM of the recovery program, computed from its source
void expect_program_results(Bench &bench, uint32_t iterations) {
  uint64_t keep[64], counter[16] = {};
  for (int i = 0; i < 64; i++) keep[i] = i;
  uint64_t stored = 0;
  for (uint32_t n = 0; n < iterations; n++) {
    counter[n & 15] += n + 1;
    keep[n & 63] = keep[n & 63] * 3 + n;
    if (n == 63) stored = keep[63];
  }
  auto word = [&](const char *name, int index) {
    return uint64_t(read_dtcm(bench, name, 2 * index)) | uint64_t(read_dtcm(bench, name, 2 * index + 1)) << 32;
  };
  for (int i = 0; i < 16; i++)
    if (word("counter", i) != counter[i]) fail("counter[%d] is 0x%lx, expected 0x%lx", i, word("counter", i), counter[i]);
  for (int i = 0; i < 64; i++)
    if (word("keep", i) != keep[i]) {
      fail("keep[%d] is 0x%lx, expected 0x%lx", i, word("keep", i), keep[i]);
      break;
    }
  if (word("result", 0) != 1) fail("time reads went backwards");
  if (word("result", 1) != iterations || word("result", 2) != stored)
    fail("result is %lu and 0x%lx, expected %u and 0x%lx", word("result", 1), word("result", 2), iterations, stored);
}

// a recovered rollback, checked step by step against the model, then a second one
void recovered(Bench &bench) {
  compare_safety_outputs(bench);
  Run run(bench);
  run.check_dtcm = true;
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 3; }, 50000, "three checkpoints");
  bench.run(150);
  if (plusarg_number("debug_hold", 0)) {
    while (bench.cycle() < 12000 && bench.check_read(reg(kCkptHold), "CKPT_HOLD")) {
    }
    return;
  }

  for (int round = 0; round < 2; round++) {
    if (!run.alarm(5 + round)) return;
    uint64_t alarm = run.alarm_cycle();
    note("alarm in cycle %lu, target step %lu, horizon %lu, %zu undo entries, %zu replay entries", alarm,
         run.model().rollbacks().back().target_step, run.model().rollbacks().back().horizon,
         run.model().rollbacks().back().unwound.size(), run.model().rollbacks().back().to_replay.size());

    // rollback status every other cycle until the first retirement
    while (!run.model().rollbacks().back().first_retire_cycle && bench.cycle() < alarm + 2000 && !bench.safe_state_seen())
      check_at(bench, kStatus, 0, kStatusReplay | kStatusSelftestBusy, "STATUS during the rollback");
    if (!run.model().rollbacks().back().first_retire_cycle) {
      fail("no retirement within 2000 cycles of the alarm in cycle %lu", alarm);
      return;
    }
    uint64_t first = run.model().rollbacks().back().first_retire_cycle;
    check_at(bench, kStatus, 0, kStatusSelftestBusy, "STATUS after the first retirement");
    bench.check_read(reg(kFaultStatus), "FAULT_STATUS after the rollback");
    bench.check_read(reg(kRollbackCount), "ROLLBACK_COUNT");
    bench.check_read(reg(kAlarmCount), "ALARM_COUNT");
    if (bench.check_read(reg(kLastRecovery), "LAST_RECOVERY")) {
      uint32_t recovery = bench.read(reg(kLastRecovery));
      if (recovery > 400) fail("recovery time %u cycles, above 400", recovery);
      note("recovery time %u cycles, first retirement in cycle %lu", recovery, first);
    }

    // the acknowledge stops the reaction timer
    bench.run(50);
    bench.check_write(reg(kFaultAck), 1, "FAULT_ACK");
    bench.check_write(reg(kFaultStatus), bit(cw_tlm::kFaultRecovered), "clear RECOVERED");
    run.run_until([&] { return !run.model().window_open(); }, 20000, "the end of the recovery window");
    bench.run(kReactCycles + 100);
    if (bench.safe_state_seen()) fail("safe_state in cycle %lu after an acknowledged recovery", bench.safe_state_cycle());
  }

  run.run_until([&] { return bench.axi().end_seen(); }, 400000, "the end of the program");
  bench.check_read(reg(kCkptCount), "CKPT_COUNT");
  bench.check_read(reg(kCkptHold), "CKPT_HOLD");
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS at the end");
  if (bench.axi().end_code()) fail("program ended with code 0x%lx", bench.axi().end_code());
  expect_program_results(bench, kIterations);
  if (run.dtcm_checks != 2) fail("%d DTCM checks at the resume, expected 2", run.dtcm_checks);
  run.watch->finish("recovered rollback");
}

// without an acknowledge the reaction timer expires
void reaction_expiry(Bench &bench) {
  compare_safety_outputs(bench);
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  if (!run.alarm() || !run.wait_first_retirement()) return;
  uint64_t first = run.model().rollbacks().back().first_retire_cycle;
  run.run_until([&] { return bench.safe_state_seen(); }, kReactCycles + 100, "the reaction timeout");
  // RECOVERED is reported in the cycle after the first retirement
  if (bench.safe_state_cycle() != first + 1 + kReactCycles + 2)
    fail("safe_state in cycle %lu, expected %lu (REACTION two cycles after the timeout)", bench.safe_state_cycle(),
         first + 1 + kReactCycles + 2);
  bench.run(4);
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after the reaction timeout");
  bench.check_read(reg(kFaultFirst), "FAULT_FIRST after the reaction timeout");
  run.watch->finish("reaction expiry");
}

// a second alarm in the recovery window: during the rollback, during replay, after replay
void window_rollback(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  bench.run(200);

  // the comparators are masked until the resume, so the flip lands there, before the first retirement
  bool flipped = false;
  run.watch->on_resume = [&](uint64_t) { flipped = run.flip_core(0, 9); };
  if (!run.alarm()) return;
  run.run_until([&] { return flipped; }, 2000, "the resume");
  run.run_until([&] { return bench.safe_state_seen(); }, 100, "the escalation");
  uint64_t second = bench.model().alarm_cycle();
  uint64_t first = run.model().rollbacks().back().first_retire_cycle;
  if (first && first <= second) note("first retirement in cycle %lu, before the second alarm in %lu", first, second);
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbWindow), "alarm during the rollback",
                        second + 1, second + 2);
}

void window_replay(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  bench.run(300);
  if (!run.alarm() || !run.wait_first_retirement()) return;
  bench.run(20);
  if (!run.model().replay_active()) {
    fail("replay over 20 cycles after the resume, horizon %lu", run.model().horizon());
    return;
  }
  run.flip_core(0, 9);
  run.run_until([&] { return bench.safe_state_seen(); }, 100, "the escalation");
  uint64_t second = bench.model().alarm_cycle();
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbWindow), "alarm during replay", second + 1, second + 2);
}

void window_after_replay(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  bench.run(200);
  if (!run.alarm() || !run.wait_first_retirement()) return;
  run.run_until([&] { return !run.model().replay_active(); }, 5000, "the horizon");
  if (!run.model().window_open()) {
    fail("recovery window closed in the cycle replay ended");
    return;
  }
  run.flip_core(0, 9);
  run.run_until([&] { return bench.safe_state_seen(); }, 100, "the escalation");
  uint64_t second = bench.model().alarm_cycle();
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbWindow), "alarm after replay", second + 1, second + 2);
}

// a storage word by the end of its hierarchical name
size_t find_word(const DesignState &state, const char *suffix) {
  std::string end(suffix);
  for (size_t i = 0; i < state.words.size(); i++) {
    const std::string &name = state.words[i].name;
    if (name.size() >= end.size() && name.compare(name.size() - end.size(), end.size(), end) == 0) return i;
  }
  fail("vpi: no storage word named *%s", suffix);
  return state.words.size();
}

// storage of one log, found as the words that change after a validation
std::vector<size_t> fresh_words(Run &run, const std::vector<size_t> &candidates, uint64_t cycles) {
  uint64_t taps = run.watch->taps.size();
  run.run_until([&] { return run.watch->taps.size() > taps; }, 50000, "a checkpoint");
  run.bench.run(6);
  DesignState::Snapshot before = run.state.snapshot(candidates);
  taps = run.watch->taps.size();
  run.bench.run(cycles);
  if (run.watch->taps.size() != taps) {
    fail("a checkpoint was taken while the log storage was identified");
    return {};
  }
  return changed_words(before, run.state.snapshot(candidates), candidates);
}

void expect_recovered(Run &run, const char *what);

// First cycle in which an escalation found by the restore (rule 6) or at the record arm (rule 5) can
// show. The restore reads its first word five cycles after the flush, the arm follows the end of the
// unwind and of the restore, and the fault bits and safe_state follow the report by one cycle.
uint64_t earliest_escalation(Run &run, int rule, const char *what) {
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  if (run.watch->flushes.empty() || run.watch->flushes.back() < rollback.alarm_cycle || !rollback.flush_cycle) {
    fail("%s: no flush after the alarm in cycle %lu", what, rollback.alarm_cycle);
    return rollback.alarm_cycle + 2;
  }
  uint64_t read = rule == 6 ? Recovery::unwind_start(rollback) : Recovery::arm_cycle(rollback);
  note("%s: flush in cycle %lu, %zu entries to unwind, rule %d no earlier than cycle %lu, safe_state in cycle %lu", what,
       rollback.flush_cycle, rollback.unwound.size(), rule, read, run.bench.safe_state_cycle());
  return read + 1;
}

// a rollback that reads a word with one bit in error corrects it, reports LOG_CORR and recovers
void expect_corrected(Run &run, const char *what) {
  Bench &bench = run.bench;
  if (!run.wait_first_retirement()) return;
  bench.run(10);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (!(status & bit(cw_tlm::kFaultLogCorr))) fail("%s: FAULT_STATUS 0x%05x without LOG_CORR", what, status);
  bench.check_read(reg(kCorrCount), what);
  expect_recovered(run, what);
  run.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 400000, "the end of the program");
  if (bench.axi().end_code()) fail("%s: program ended with code 0x%lx", what, bench.axi().end_code());
  run.watch->finish(what);
}

void storage_error(Bench &bench, int depth, int bits, const char *what) {
  Run run(bench);
  run.check_dtcm = bits == 1;
  if (!run.start(kModeRecover)) return;
  run.state.collect();
  std::vector<size_t> candidates = run.state.arrays_of_depth(depth);
  if (candidates.empty()) {
    fail("vpi: no array of %d words found for the %s", depth, what);
    return;
  }
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  std::vector<size_t> fresh = fresh_words(run, candidates, 60);
  if (fresh.empty()) {
    fail("vpi: no %s word changed after the checkpoint", what);
    return;
  }
  const StorageWord &word = run.state.words[fresh[0]];
  note("%d bits flipped in %s[%zu] of %d bits, %zu words changed", bits, word.name.c_str(), word.row, word.width,
       fresh.size());
  std::vector<uint32_t> data = run.state.read(fresh[0]);
  for (int i = 0; i < bits; i++) run.state.flip(fresh[0], i);
  if (depth == 256) {
    run.model().flip_undo(0, bits);
  } else {
    // the row's entry by its step count, which fills the low bits of the row
    uint64_t step = uint64_t(data[0]) | uint64_t(data[1]) << 32;
    size_t age = 0, appended = run.model().replay_appended();
    Recovery::ReplayEntry entry;
    while (age < appended) {
      run.model().replay_entry(appended - 1 - age, entry);
      if (entry.step == step) break;
      age++;
    }
    if (age == appended) fail("%s: no entry of the model at step %lu", what, step);
    run.model().flip_replay(age, bits);
  }
  if (!run.alarm()) return;
  uint64_t alarm = run.alarm_cycle();
  if (bits == 1) {
    expect_corrected(run, what);
    if (run.dtcm_checks != 1) fail("%s: %d DTCM checks at the resume, expected 1", what, run.dtcm_checks);
    return;
  }
  run.run_until([&] { return bench.safe_state_seen(); }, 1000, "the escalation");

  // the replay entry escalates in the cycle that the model derives from the rewind and the reads
  // before it, and safe_state follows by one cycle
  uint64_t earliest = alarm + 2, latest = alarm + 400;
  if (depth == 64) {
    const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
    if (escalations.empty() || escalations[0].rule != 4)
      fail("%s: the model escalates by rule %d, expected rule 4", what, escalations.empty() ? 0 : escalations[0].rule);
    earliest = latest = bench.model().safe_state_cycle();
    note("%s: rewind in cycle %lu, safe_state predicted in cycle %lu", what,
         Recovery::arm_cycle(run.model().rollbacks().back()), earliest);
  }
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultLogUncorr), what, earliest, latest);
}

void undo_uncorrectable(Bench &bench) { storage_error(bench, 256, 2, "undo log"); }
void replay_uncorrectable(Bench &bench) { storage_error(bench, 64, 2, "replay log"); }
void undo_corrected(Bench &bench) { storage_error(bench, 256, 1, "undo entry with one bit in error"); }
void replay_corrected(Bench &bench) { storage_error(bench, 64, 1, "replay entry with one bit in error"); }

// words written by the tap and left alone until the next one are the new checkpoint buffer
void buffer_error(Bench &bench, int bits) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.state.collect();
  std::vector<size_t> candidates;
  for (size_t i = 0; i < run.state.words.size(); i++) {
    const StorageWord &word = run.state.words[i];
    if (word.width >= 39 && word.depth != 64 && word.depth != 256 && word.depth < 1024) candidates.push_back(i);
  }
  DesignState::Snapshot before, after;
  uint64_t tap = 0;
  run.run_until([&] { return run.watch->taps.size() >= 3; }, 50000, "three checkpoints");
  run.watch->on_tap = [&](uint64_t cycle) {
    if (tap) return;
    tap = cycle;
    before = run.state.snapshot(candidates);
  };
  run.run_until([&] { return tap != 0; }, 50000, "a checkpoint after the setup");
  bench.run(2);
  after = run.state.snapshot(candidates);
  bench.run(60);
  DesignState::Snapshot later = run.state.snapshot(candidates);
  std::vector<size_t> written = changed_words(before, after, candidates), picked;
  std::vector<size_t> moving = changed_words(after, later, candidates);
  for (size_t i : written)
    if (std::find(moving.begin(), moving.end(), i) == moving.end()) picked.push_back(i);
  std::stable_sort(picked.begin(), picked.end(), [&](size_t a, size_t b) {
    return (run.state.words[a].width == 72) > (run.state.words[b].width == 72);
  });
  if (picked.empty() || run.watch->taps.back() != tap) {
    fail("vpi: no checkpoint buffer word found (%zu written at the tap, %zu moving after it)", written.size(),
         moving.size());
    return;
  }
  const StorageWord &word = run.state.words[picked[0]];
  note("%d bits flipped in %s[%zu] of %d bits, %zu candidates", bits, word.name.c_str(), word.row, word.width,
       picked.size());
  bench.set_flipped({"u_recovery_formal_chk.a_restore_word"},
                    "it compares the restored codeword with one coded from the checker's copy of the tap");
  for (int i = 0; i < bits; i++) run.state.flip(picked[0], i);

  // The place of the word in the restore order: a shadow register by its number, and the pc for
  // bit 0 of a CSR buffer. Another word leaves the cycle open.
  int restore_word = -1;
  size_t at = word.name.find("u_shadow.g_reg[");
  if (at != std::string::npos) restore_word = std::atoi(word.name.c_str() + at + 15);
  if (word.name.size() >= 7 && word.name.compare(word.name.size() - 7, 7, "codes_q") == 0) restore_word = 0;
  if (restore_word < 0) note("%s is not a restore word of a known place, so the escalation cycle is not checked", word.name.c_str());
  run.model().flip_buffer(true, bits, std::max(restore_word, 0));
  if (!run.alarm()) return;
  uint64_t alarm = run.alarm_cycle();
  if (bits == 1) {
    expect_corrected(run, "checkpoint buffer word with one bit in error");
    return;
  }
  run.run_until([&] { return bench.safe_state_seen(); }, 1000, "the escalation");
  uint64_t earliest = earliest_escalation(run, 6, "checkpoint buffer"), latest = alarm + 400;
  if (restore_word >= 0) earliest = latest = bench.model().safe_state_cycle();
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultLogUncorr), "checkpoint buffer", earliest, latest);
}

void buffer_uncorrectable(Bench &bench) { buffer_error(bench, 2); }
void buffer_corrected(Bench &bench) { buffer_error(bench, 1); }

// gate record words: written by the commit, holding the access address and steady while it waits
std::vector<size_t> record_words(Run &run, const std::vector<size_t> &candidates, const DesignState::Snapshot &before,
                                 uint32_t address) {
  DesignState::Snapshot after = run.state.snapshot(candidates);
  run.bench.run(10);
  std::vector<size_t> moving = changed_words(after, run.state.snapshot(candidates), candidates);
  std::vector<size_t> found;
  for (size_t i : changed_words(before, after, candidates)) {
    if (std::find(moving.begin(), moving.end(), i) != moving.end()) continue;
    const std::vector<uint32_t> &data = after[i];
    bool holds = false;
    int width = run.state.words[i].width;
    for (int shift = 0; shift + 32 <= width && !holds; shift++) {
      uint64_t low = data[shift / 32] >> (shift % 32);
      if (shift % 32 && shift / 32 + 1 < int(data.size())) low |= uint64_t(data[shift / 32 + 1]) << (32 - shift % 32);
      holds = uint32_t(low) == address;
    }
    if (holds) found.push_back(i);
  }

  // the record by the name its storage has in the hierarchy, then by its codeword width
  std::stable_sort(found.begin(), found.end(), [&](size_t a, size_t b) {
    auto rank = [&](size_t i) {
      const StorageWord &word = run.state.words[i];
      return (word.name.find("rec") != std::string::npos ? 2 : 0) + (word.width == 72 ? 1 : 0);
    };
    return rank(a) > rank(b);
  });
  return found;
}

// Column of data bit i in the SECDED code of the record words: the weight-3 check patterns in
// ascending order, then a rotating 0x1f. The code is linear, so changing data bits flips the
// check byte by the XOR of their columns and the codeword stays valid with its own tag.
uint32_t secded_column(int bit) {
  int index = 0;
  for (uint32_t value = 0; value < 256; value++)
    if (__builtin_popcount(value) == 3 && index++ == bit) return value;
  uint32_t pattern = 0x1F;
  for (int i = index; i < bit; i++) pattern = ((pattern << 1) | (pattern >> 7)) & 0xFF;
  return pattern;
}

// lowest bit position at which a stored word holds the given 32-bit value, or -1
int address_shift(const std::vector<uint32_t> &data, int width, uint32_t address) {
  for (int at = 0; at + 32 <= width; at++) {
    uint64_t low = data[at / 32] >> (at % 32);
    if (at % 32 && at / 32 + 1 < int(data.size())) low |= uint64_t(data[at / 32 + 1]) << (32 - at % 32);
    if (uint32_t(low) == address) return at;
  }
  return -1;
}

// moves the address field of a stored record request word from one address to another
bool retarget_record_word(Run &run, size_t word, uint32_t from, uint32_t to) {
  const StorageWord &storage = run.state.words[word];
  if (storage.name.size() < 2 || storage.name.compare(storage.name.size() - 2, 2, "_q") != 0) return false;
  std::string check_name = storage.name.substr(0, storage.name.size() - 2) + "_check_q";
  size_t check = run.state.words.size();
  for (size_t i = 0; i < run.state.words.size(); i++)
    if (run.state.words[i].name == check_name && run.state.words[i].width == 8) check = i;
  if (check == run.state.words.size()) return false;
  std::vector<uint32_t> data = run.state.read(word);
  int shift = -1;
  for (int at = 0; at + 32 <= storage.width && at + 32 <= 64 && shift < 0; at++) {
    uint64_t low = data[at / 32] >> (at % 32);
    if (at % 32 && at / 32 + 1 < int(data.size())) low |= uint64_t(data[at / 32 + 1]) << (32 - at % 32);
    if (uint32_t(low) == from) shift = at;
  }
  if (shift < 0) return false;
  std::vector<uint32_t> code = run.state.read(check);
  uint32_t delta = from ^ to;
  for (int i = 0; i < 32; i++) {
    if (!(delta >> i & 1)) continue;
    int bit = shift + i;
    data[bit / 32] ^= 1u << (bit % 32);
    code[0] ^= secded_column(bit);
  }
  run.bench.set_flipped({"u_gate_formal_chk.a_rec_view", "u_gate_formal_chk.a_replay_mismatch"},
                        "the checker keeps the committed request, so it sees the stored one differ and "
                        "predicts no mismatch");
  run.state.write(word, data);
  run.state.write(check, code);
  run.bench.top()->eval();
  return true;
}

enum RecordFault { kRecordCorrected, kRecordUncorrectable, kRecordMismatch };

void record_case(Bench &bench, RecordFault fault) {
  bool mismatch = fault == kRecordMismatch;
  Run run(bench);
  if (!run.start(kModeSlowLoads)) return;
  run.state.collect();
  std::vector<size_t> candidates;
  for (size_t i = 0; i < run.state.words.size(); i++) {
    const StorageWord &word = run.state.words[i];
    bool record = word.name.find(".g_record.") != std::string::npos;
    if ((word.width >= 39 || (record && word.width >= 32)) && word.depth < 1024 && word.depth != 64 &&
        word.depth != 256)
      candidates.push_back(i);
  }
  DesignState::Snapshot before = run.state.snapshot(candidates);

  // first slow load: committed, then its record words are known
  size_t axi = run.watch->axi_requests;
  run.run_until([&] { return run.watch->axi_requests > axi; }, 20000, "the first slow load on AXI");
  bench.run(2);
  std::vector<size_t> first = record_words(run, candidates, before, kSlowBase);
  if (first.empty()) {
    fail("vpi: no gate record word holding 0x%08x found", kSlowBase);
    return;
  }
  std::map<size_t, std::vector<uint32_t>> saved;
  for (size_t i : first) saved[i] = run.state.read(i);

  // second slow load, changed or flipped while it waits for its response
  if (mismatch) {
    before = run.state.snapshot(candidates);
    axi = run.watch->axi_requests;
    run.run_until([&] { return run.watch->axi_requests > axi; }, 20000, "the second slow load on AXI");
    bench.run(2);
    std::vector<size_t> second = record_words(run, candidates, before, kSlowBase + 8);
    size_t changed = run.state.words.size();
    for (size_t i : second)
      if (saved.count(i) && retarget_record_word(run, i, kSlowBase + 8, kSlowBase)) {
        changed = i;
        break;
      }
    if (changed == run.state.words.size()) {
      fail("vpi: no record word of the second load with a separate check word found");
      return;
    }
    note("address of the second record set to that of the first, tag and check bits kept consistent, in %s",
         run.state.words[changed].name.c_str());
    Recovery::Request stale;
    stale.address = kSlowBase;
    stale.size = 3;
    run.model().replace_record(stale);
  } else {
    // Only the record's own storage is flipped. The register shadow can hold the same address, and
    // an error there escalates by rule 6 in the restore with the same fault bits.
    int bits = fault == kRecordCorrected ? 1 : 2;
    size_t stored = run.state.words.size();
    for (size_t i : first) {
      const std::string &name = run.state.words[i].name;
      if (name.find(".g_record.") == std::string::npos || name.compare(name.size() - 2, 2, "_q") != 0) continue;
      std::vector<uint32_t> old = run.state.read(i);
      int shift = address_shift(old, run.state.words[i].width, kSlowBase);
      if (shift < 0) continue;
      for (int b = 0; b < bits; b++) run.state.flip(i, shift + 4 + b);
      bench.top()->eval();
      if (run.state.read(i) != old) {
        stored = i;
        break;
      }
    }
    if (stored == run.state.words.size()) {
      fail("vpi: none of the %zu words holding the address is gate record storage that keeps a flip", first.size());
      return;
    }
    const StorageWord &word = run.state.words[stored];
    note("%d bits flipped in %s of %d bits, %zu words hold the address", bits, word.name.c_str(), word.width,
         first.size());
    run.model().flip_record(bits);
  }
  bench.run(10);
  if (!run.alarm()) return;
  uint64_t alarm = run.alarm_cycle();
  if (!run.model().rollbacks().back().record_armed) fail("the model did not arm the record for the rollback target");
  if (fault == kRecordCorrected) {
    expect_corrected(run, "gate record word with one bit in error");
    return;
  }
  run.run_until([&] { return bench.safe_state_seen(); }, 2000, "the escalation");
  if (mismatch) {
    run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbMismatch), "changed gate record", alarm + 2, alarm + 1200);
    return;
  }
  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != 5)
    fail("the model escalates by rule %d, expected rule 5 for the armed record", escalations.empty() ? 0 : escalations[0].rule);
  if (!run.watch->resumes.empty() && bench.safe_state_seen())
    note("safe_state in cycle %lu, resume in cycle %lu", bench.safe_state_cycle(), run.watch->resumes.back());
  uint64_t earliest = earliest_escalation(run, 5, "uncorrectable gate record");
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultLogUncorr), "uncorrectable gate record", earliest,
                        alarm + 1200);
}

void record_uncorrectable(Bench &bench) { record_case(bench, kRecordUncorrectable); }
void record_mismatch(Bench &bench) { record_case(bench, kRecordMismatch); }
void record_corrected(Bench &bench) { record_case(bench, kRecordCorrected); }

// A replay entry overwritten by the codeword its row held two turns of the log earlier. Log
// positions count modulo twice the depth, so that codeword is valid for the row and position.
void replay_mismatch(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover, 1200)) return;
  run.state.collect();
  std::vector<size_t> rows = run.state.arrays_of_depth(64);
  if (rows.empty()) {
    fail("vpi: no array of 64 words found for the replay log");
    return;
  }
  std::map<size_t, std::vector<std::vector<uint32_t>>> history;
  for (size_t i : rows) history[i].push_back(run.state.read(i));
  size_t turned = 0;
  bench.monitors.push_back([&] {
    for (size_t i : rows) {
      std::vector<uint32_t> now = run.state.read(i);
      if (now == history[i].back()) continue;
      history[i].push_back(now);
      if (history[i].size() > 4) history[i].erase(history[i].begin());
      if (history[i].size() == 4) turned++;
    }
  });
  run.run_until([&] { return turned >= 64; }, 400000, "two full turns of the replay log");
  std::vector<size_t> fresh = fresh_words(run, rows, 60);
  size_t pick = rows.size();
  for (size_t i : fresh)
    if (history[i].size() >= 3 && history[i][history[i].size() - 3] != history[i].back()) {
      pick = i;
      break;
    }
  if (pick == rows.size()) {
    fail("vpi: no replay row with an entry of two turns earlier found (%zu rows changed)", fresh.size());
    return;
  }
  note("replay row %s[%zu] set back to its entry of two turns earlier", run.state.words[pick].name.c_str(),
       run.state.words[pick].row);
  run.state.write(pick, history[pick][history[pick].size() - 3]);
  Recovery::ReplayEntry stale;
  stale.kind = Recovery::kRetire;
  stale.csr = 0xC01;
  run.model().replace_replay(0, stale);
  if (!run.alarm()) return;
  uint64_t alarm = run.alarm_cycle();
  run.run_until([&] { return bench.safe_state_seen(); }, 2000, "the escalation");
  run.expect_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbMismatch), "replay entry of two turns earlier",
                        alarm + 2, alarm + 2000);
}

// a functional reset in the middle of a rollback
void rst_in_rollback(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  bench.run(200);
  if (!run.alarm()) return;
  run.run_until([&] { return !run.watch->flushes.empty(); }, 2000, "the flush");
  bench.run(3);
  if (!run.model().in_rollback()) fail("rollback over before the reset");
  note("rst_n asserted in cycle %lu, alarm in cycle %lu, flush in cycle %lu", bench.cycle(), run.alarm_cycle(),
       run.watch->flushes.back());
  bench.rst_assert();
  bench.run(6);
  bench.rst_release();
  uint64_t release = bench.cycle();
  auto edge = bench.burst({{false, reg(kStatus), 0, 0xF}, {false, reg(kStatus), 0, 0xF}}, release + 1);
  if (!edge[0].error) fail("STATUS read in cycle %lu, before the functional domain leaves reset, was served", release + 1);
  if (edge[1].error || !(edge[1].data & (1u << 5)))
    fail("STATUS in the first cycle after the functional reset is 0x%08x%s, expected served with SAFE_STATE",
         edge[1].data, edge[1].error ? " PSLVERR" : "");
  uint32_t status = bench.read(reg(kFaultStatus));
  if (!(status & bit(cw_tlm::kFaultRbInterrupted))) fail("FAULT_STATUS 0x%05x without RB_INTERRUPTED", status);
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after the interrupted rollback");
  bench.check_read(reg(kFaultFirst), "FAULT_FIRST after the interrupted rollback");
  if (!bench.top()->safe_state) fail("safe_state low after an interrupted rollback");

  // sticky through a second functional reset, cleared by software alone
  bench.rst_assert();
  bench.run(6);
  bench.rst_release();
  bench.run(6);
  if (!(bench.read(reg(kFaultStatus)) & bit(cw_tlm::kFaultRbInterrupted))) fail("RB_INTERRUPTED lost in a functional reset");
  bench.check_write(reg(kFaultStatus), bit(cw_tlm::kFaultRbInterrupted), "clear RB_INTERRUPTED");
  bench.run(2);
  if (bench.read(reg(kFaultStatus)) & bit(cw_tlm::kFaultRbInterrupted)) fail("RB_INTERRUPTED not cleared by software");
  if (!bench.top()->safe_state) fail("safe_state left with RB_INTERRUPTED cleared");

  // the cores stay halted after RUN
  uint64_t retired = run.watch->retirements, axi = bench.axi().log().size();
  bench.start();
  bench.run(1000);
  if (run.watch->retirements != retired || bench.axi().log().size() != axi)
    fail("cores ran in the safe state after the functional reset");
}

// a power-on reset in the middle of a rollback leaves nothing behind
void por_in_rollback(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
  bench.run(200);
  if (!run.alarm()) return;
  run.run_until([&] { return !run.watch->flushes.empty(); }, 2000, "the flush");
  bench.run(3);
  bench.por_assert();
  bench.run(6);
  bench.por_release();
  uint64_t release = bench.cycle();
  Bench::Result early = bench.access(false, reg(kFaultStatus), 0, 0xF, release + 2);
  if (early.error || early.data) fail("FAULT_STATUS in the first cycle of the power-on domain is 0x%08x%s", early.data,
                                      early.error ? " PSLVERR" : "");
  for (uint32_t offset : {kFaultStatus, kFaultFirst, kLastRecovery, kRollbackCount, kAlarmCount, kStatus})
    bench.check_read(reg(offset), "after power-on reset in a rollback");
  if (bench.top()->safe_state) fail("safe_state after power-on reset");

  // the program runs again, its core register access included
  bench.wait_init();
  bench.axi().clear_end();
  bench.clear_divergence();
  if (!boot_program(bench, kModeRegister)) return;
  run.run_until([&] { return bench.axi().end_seen(); }, 100000, "the end of the program after the reset");
  if (read_dtcm(bench, "result", 0) != 0x1234) fail("core register access after the reset read 0x%08x",
                                                    read_dtcm(bench, "result", 0));
  if (bench.safe_state_seen()) fail("safe_state after the rerun");
}

// monitors and callbacks of a test's runs go with them
struct Detach {
  Bench &bench;
  ~Detach() {
    bench.monitors.clear();
    bench.axi().on_request = nullptr;
  }
};

// after a rollback, checks of the fault registers against the model and the acknowledge
void expect_recovered(Run &run, const char *what) {
  Bench &bench = run.bench;
  if (bench.safe_state_seen()) {
    fail("%s: safe_state in cycle %lu, FAULT_STATUS 0x%05x", what, bench.safe_state_cycle(), bench.read(reg(kFaultStatus)));
    return;
  }
  bench.check_read(reg(kFaultStatus), what);
  bench.check_read(reg(kFaultFirst), what);
  bench.check_read(reg(kRollbackCount), what);
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  if (bench.check_read(reg(kLastRecovery), what)) {
    uint32_t recovery = bench.read(reg(kLastRecovery));
    if (recovery > kRecoveryLimit) fail("%s: recovery time %u cycles, above 400", what, recovery);
    note("%s: alarm in cycle %lu, first retirement in cycle %lu, recovery time %u cycles", what, rollback.alarm_cycle,
         rollback.first_retire_cycle, recovery);
  }
  if (!run.model().escalations().empty())
    fail("%s: the model escalates by rule %d (%s)", what, run.model().escalations()[0].rule,
         run.model().escalations()[0].reason.c_str());
  bench.check_write(reg(kFaultAck), 1, "FAULT_ACK");
  bench.check_write(reg(kFaultStatus), bit(cw_tlm::kFaultRecovered), "clear RECOVERED");
}

// A wfi waits after the resume and is woken more than 400 cycles after the alarm. The boundary is
// placed before the waiting wfi by an interval request that the retirement of the instruction
// before it raises, and the interrupt is compared with a run without the flip.
void first_wfi_wait(Bench &bench) {
  struct Trap {
    uint64_t step = 0, pc = 0;
    int cause = -1;
  };
  const uint32_t wfi_pc = symbol("wfi_waiting");
  const Probe *pc = bench.core_signal(0, "ret_pc");
  const Probe *waiting = bench.core_signal(0, "stat_wfi");
  if (!pc || !waiting) return;
  Detach detach{bench};

  auto play = [&](bool flip, Trap &trap) {
    bench.monitors.clear();
    bench.axi().clear_end();
    bench.axi().clear_log();
    if (flip) compare_safety_outputs(bench);
    Run run(bench);
    if (!run.start(kModeWfiWait)) return;
    uint64_t tap = 0, tap_step = 0;
    run.watch->on_tap = [&](uint64_t cycle) {
      if (!tap && bench.value(waiting) && run.model().tap_pending()) {
        tap = cycle;
        tap_step = run.model().next_step();
      }
    };
    run.watch->on_retire = [&](uint64_t, const Recovery::Event &event) {
      if (event.kind == Recovery::kInterrupt && trap.cause < 0) {
        trap.step = event.step;
        trap.pc = bench.value(pc);
        trap.cause = event.cause;
      }
    };
    if (!run.run_until([&] { return tap != 0; }, 20000, "a checkpoint tapped while the wfi waits")) return;
    note("tap in cycle %lu at step %lu with the wfi at 0x%08x waiting", tap, tap_step, wfi_pc);

    if (!flip) {
      bench.run(600);
      bench.irq_ext = 1;
    } else {
      bench.run(30);
      if (!run.alarm()) return;
      uint64_t alarm = run.alarm_cycle();
      const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
      if (rollback.target_step != tap_step || rollback.replay)
        fail("model: target step %lu and replay %d, expected the tapped step %lu and no replay", rollback.target_step,
             rollback.replay, tap_step);

      // the wfi must still wait when the limit would have been reached
      while (bench.cycle() < alarm + kRecoveryLimit + 100) {
        bench.tick();
        if (bench.safe_state_seen() || rollback.first_retire_cycle) break;
      }
      if (rollback.first_retire_cycle) fail("retirement in cycle %lu before the interrupt", rollback.first_retire_cycle);
      if (!bench.value(waiting)) fail("the main core has no waiting wfi %lu cycles after the alarm", bench.cycle() - alarm);
      bench.irq_ext = 1;
      if (!run.wait_first_retirement()) return;
      note("first retirement %lu cycles after the alarm, the model counts %lu of them",
           rollback.first_retire_cycle - alarm, rollback.recovery_cycles);
      if (rollback.first_retire_cycle - alarm <= kRecoveryLimit)
        fail("first retirement %lu cycles after the alarm, the wfi wait did not pass the limit",
             rollback.first_retire_cycle - alarm);
      bench.run(10);
      expect_recovered(run, "wfi wait after the resume");
    }
    run.run_until([&] { return bench.axi().end_seen(); }, 100000, "the end of the program");
    if (bench.axi().end_code()) fail("program ended with code 0x%lx", bench.axi().end_code());
    if (read_dtcm(bench, "result", 0) != 1) fail("%u interrupts taken, expected 1", read_dtcm(bench, "result", 0));
    run.watch->finish(flip ? "wfi wait after the resume" : "wfi run without a flip");
  };

  Trap reference, trap;
  play(false, reference);
  if (reference.cause < 0) {
    fail("no interrupt taken in the run without a flip");
    return;
  }
  play(true, trap);
  if (trap.step != reference.step || trap.pc != reference.pc || trap.cause != reference.cause)
    fail("interrupt taken at step %lu, pc 0x%lx, cause %d, the run without a flip took it at step %lu, pc 0x%lx, "
         "cause %d",
         trap.step, trap.pc, trap.cause, reference.step, reference.pc, reference.cause);
}

// a periodic tap and the device access presented after it at the same step count
struct Boundary {
  uint64_t step = 0, tap = 0, presented = 0;
  uint32_t address = 0;
  bool found = false;
};

void watch_boundary(Run &run, Boundary &boundary, uint64_t &last_tap, uint64_t &last_step) {
  Bench &bench = run.bench;
  const Probe *valid = bench.core_signal(0, "dev_req_valid");
  const Probe *address = bench.core_signal(0, "dev_req_addr");
  auto previous = std::make_shared<bool>(false);
  run.watch->on_tap = [&run, &last_tap, &last_step](uint64_t cycle) {
    if (!run.model().tap_pending()) return;
    last_tap = cycle;
    last_step = run.model().next_step();
  };
  bench.monitors.push_back([&bench, &run, &boundary, &last_tap, &last_step, valid, address, previous] {
    bool now = bench.value(valid);
    if (now && !*previous && !boundary.found && last_tap && last_step == run.model().next_step() &&
        bench.cycle() > last_tap) {
      boundary = {last_step, last_tap, bench.cycle(), uint32_t(bench.value(address)), true};
    }
    *previous = now;
  });
}

// The first instruction after the resume is a device access that is not armed. A periodic boundary
// falls right before it, the access is presented while the tap awaits validation and reuses it,
// and the alarm comes after the validation, in the cycle of the commit decision, which drops the
// access. The flip cycle is taken from a run without a flip.
void first_access_case(Bench &bench, ProgramMode mode, uint32_t iterations, uint32_t timeout, const char *what,
                       const std::function<void()> &at_end = nullptr) {
  bench.options().slow_latency = mode == kModeSlowRuns ? 600 : 8000;
  std::vector<std::pair<uint64_t, uint32_t>> requests;
  Detach detach{bench};
  bench.axi().on_request = [&](bool, uint32_t addr, int, uint64_t, uint64_t cycle) { requests.push_back({cycle, addr}); };
  auto setup = [&] { bench.check_write(reg(kBusTimeout), timeout, "BUS_TIMEOUT"); };

  Boundary reference;
  {
    bench.monitors.clear();
    bench.axi().clear_end();
    Run run(bench);
    if (!run.start(mode, iterations, setup)) return;
    uint64_t last_tap = 0, last_step = 0;
    watch_boundary(run, reference, last_tap, last_step);
    run.run_until([&] { return bench.axi().end_seen(); }, 200000, "the end of the run without a flip");
    run.watch->finish("run without a flip");
    bench.monitors.clear();
  }
  if (!reference.found) {
    fail("%s: no periodic boundary right before a device access in the run without a flip", what);
    return;
  }
  note("periodic tap in cycle %lu at step %lu, access to 0x%08x presented %lu cycles later", reference.tap,
       reference.step, reference.address, reference.presented - reference.tap);

  requests.clear();
  bench.axi().clear_end();
  compare_safety_outputs(bench);
  Run run(bench);
  if (!run.start(mode, iterations, setup)) return;
  uint64_t flip_at = 0;
  bool flipped = false;
  uint64_t lead = reference.presented - reference.tap - 1;
  run.watch->on_tap = [&](uint64_t cycle) {
    if (run.model().tap_pending() && run.model().next_step() == reference.step) flip_at = cycle + lead;
  };
  bench.monitors.push_back([&] {
    if (flip_at && !flipped && bench.cycle() == flip_at) flipped = run.flip_core(0, 5);
  });
  if (!run.run_until([&] { return flipped; }, 200000, "the flip after the periodic tap")) return;
  uint64_t tap = flip_at - lead;
  if (!run.run_until([&] { return !run.model().rollbacks().empty() || bench.safe_state_seen(); }, 40, "the alarm"))
    return;
  if (run.model().rollbacks().empty()) {
    fail("%s: safe_state in cycle %lu instead of a rollback", what, bench.safe_state_cycle());
    return;
  }
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  uint64_t divergence = bench.divergence_cycle();
  if (divergence <= tap || divergence > tap + lead + 1)
    fail("%s: divergence in cycle %lu, outside cycles %lu to %lu between the tap and the presentation", what, divergence,
         tap + 1, tap + lead + 1);
  if (rollback.target_step != reference.step || rollback.record_armed || rollback.replay)
    fail("%s: model target step %lu, record armed %d, replay %d, expected step %lu with neither", what,
         rollback.target_step, rollback.record_armed, rollback.replay, reference.step);
  for (const auto &request : requests)
    if (request.second == reference.address)
      fail("%s: access to 0x%08x issued in cycle %lu, before the rollback", what, request.second, request.first);

  if (!run.wait_first_retirement()) return;
  note("%s: first retirement %lu cycles after the alarm, the model counts %lu of them", what,
       rollback.first_retire_cycle - rollback.alarm_cycle, rollback.recovery_cycles);
  bench.run(10);
  expect_recovered(run, what);
  run.run_until([&] { return bench.axi().end_seen(); }, 200000, "the end of the program");
  if (bench.axi().end_code()) fail("%s: program ended with code 0x%lx", what, bench.axi().end_code());
  if (reference.address != kRegsBase) {
    int issued = 0;
    for (const auto &request : requests) issued += request.second == reference.address;
    if (issued != 1) fail("%s: %d AXI transactions to 0x%08x, expected 1", what, issued, reference.address);
  }
  if (at_end) at_end();
  run.watch->finish(what);
}

void first_access_slow(Bench &bench) { first_access_case(bench, kModeSlowRuns, kIterations, 1000, "slow first access"); }

// A slow load times out and faults, and its transaction stays open while register reads follow.
// The first access after the resume is a register read, issued while the bus is still busy with
// the load committed before the alarm.
void unarmed_behind_response(Bench &bench) {
  first_access_case(bench, kModeOpenLoad, 2000, 64, "access behind an open load", [&] {
    if (read_dtcm(bench, "result", 0) != 1 || read_dtcm(bench, "result", 2) != 5)
      fail("%u traps with cause %u, expected the one load access fault", read_dtcm(bench, "result", 0),
           read_dtcm(bench, "result", 2));
  });
}

// The replay log is filled by back-to-back time reads at the longest interval, so the replay
// high-water mark ends the first interval. A flip in a later interval with about 60 entries
// reserved rolls back over a nearly full log.
void replay_high_mark(Bench &bench) {
  compare_safety_outputs(bench);
  Run run(bench);
  constexpr uint32_t kReads = 600;
  if (!run.start(kModeInputReads, kReads, [&] { bench.check_write(reg(kCkptInterval), 4096, "CKPT_INTERVAL"); }))
    return;
  size_t most = 0;
  bench.monitors.push_back([&] { most = std::max(most, run.model().replay_reserved()); });
  if (!run.run_until([&] { return run.model().checkpoint_count() >= 1; }, 50000, "the high-water checkpoint")) return;
  if (most < 62) fail("the first checkpoint came with %zu replay entries reserved, expected the high-water mark of 62", most);
  bench.check_read(reg(kCkptCount), "CKPT_COUNT after the high-water checkpoint");

  uint32_t count = run.model().checkpoint_count();
  if (!run.run_until([&] { return run.model().checkpoint_count() > count && run.model().replay_reserved() >= 58; }, 50000,
                     "58 replay entries in the second interval"))
    return;
  if (!run.alarm()) return;
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  note("alarm in cycle %lu, %zu replay entries to replay, %zu reserved at most", rollback.alarm_cycle,
       rollback.to_replay.size(), most);
  if (rollback.to_replay.size() < 56) fail("%zu entries to replay, expected a nearly full log", rollback.to_replay.size());
  if (!run.wait_first_retirement()) return;
  run.run_until([&] { return !run.model().replay_active() || bench.safe_state_seen(); }, 5000, "the horizon");
  bench.run(10);
  expect_recovered(run, "rollback over a nearly full replay log");
  run.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 400000, "the end of the program");
  if (bench.axi().end_code()) fail("program ended with code 0x%lx", bench.axi().end_code());
  if (most > 63) fail("%zu replay entries reserved, above the hold level of 63", most);
  if (read_dtcm(bench, "result", 0) != 1) fail("time reads went backwards");
  if (read_dtcm(bench, "result", 2) != kReads) fail("%u time reads, expected %u", read_dtcm(bench, "result", 2), kReads);
  bench.check_read(reg(kCkptCount), "CKPT_COUNT at the end");
  run.watch->finish("replay log at its high-water mark");
}

// A debug request just after a validation is recorded, and a flip later in the same interval
// rolls back over it, so the debug entry is replayed at its step count.
void replay_debug(Bench &bench) {
  compare_safety_outputs(bench);
  Run run(bench);
  run.check_dtcm = true;
  if (!run.start(kModeRecover)) return;
  if (!run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints")) return;
  uint32_t count = run.model().checkpoint_count();
  if (!run.run_until([&] { return run.model().checkpoint_count() > count; }, 50000, "a validation")) return;
  uint64_t debug_step = 0;
  run.watch->on_retire = [&](uint64_t, const Recovery::Event &event) {
    if (event.kind == Recovery::kDebug && !debug_step) {
      debug_step = event.step;
      bench.debug_req = 0;
    }
  };
  bench.run(5);
  bench.debug_req = 1;
  if (!run.run_until([&] { return debug_step != 0; }, 200, "the debug entry")) return;
  bench.run(40);
  if (run.model().checkpoint_count() != count + 1) note("a checkpoint was validated after the debug entry");
  if (!run.alarm()) return;
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  bool recorded = false;
  for (const Recovery::ReplayEntry &entry : rollback.to_replay)
    recorded |= entry.kind == Recovery::kDebug && entry.step == debug_step;
  if (!recorded) {
    fail("the debug entry at step %lu is not among the %zu entries to replay", debug_step, rollback.to_replay.size());
    return;
  }
  uint64_t replayed = 0;
  run.watch->on_retire = [&](uint64_t cycle, const Recovery::Event &event) {
    if (event.kind == Recovery::kDebug && run.model().replay_active()) {
      if (event.step != debug_step) fail("debug entry replayed at step %lu, recorded at %lu", event.step, debug_step);
      replayed = cycle;
    }
  };
  if (!run.wait_first_retirement()) return;
  run.run_until([&] { return !run.model().replay_active() || bench.safe_state_seen(); }, 5000, "the horizon");
  if (!replayed) fail("no debug entry retired during replay");
  bench.run(10);
  expect_recovered(run, "replayed debug entry");
  run.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 400000, "the end of the program");
  if (bench.axi().end_code()) fail("program ended with code 0x%lx", bench.axi().end_code());
  expect_program_results(bench, kIterations);
  if (read_dtcm(bench, "cw_debug_count") != 1)
    fail("the debug entry ran %u times to completion, expected once", read_dtcm(bench, "cw_debug_count"));
  run.watch->finish("replayed debug entry");
}

// The rollback controller's latched horizon is set back to the step of an entry that is still to
// be replayed, so replay ends with entries left (escalation rule 9).
void replay_short(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.state.collect();
  size_t horizon = find_word(run.state, ".u_rb_ctl.horizon_q");
  if (horizon == run.state.words.size()) return;
  if (!run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints")) return;
  bench.run(300);
  if (!run.alarm()) return;
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  std::vector<uint32_t> value = run.state.read(horizon);
  uint64_t latched = value[0] | (value.size() > 1 ? uint64_t(value[1]) << 32 : 0);
  if (latched != rollback.horizon) fail("latched horizon %lu, the model's horizon is %lu", latched, rollback.horizon);
  if (rollback.to_replay.size() < 4) {
    fail("%zu entries to replay, at least 4 needed", rollback.to_replay.size());
    return;
  }
  uint64_t early = rollback.to_replay[rollback.to_replay.size() - 3].step;
  value[0] = uint32_t(early);
  if (value.size() > 1) value[1] = uint32_t(early >> 32);
  bench.set_flipped({"u_recovery_formal_chk.a_horizon", "u_recovery_formal_chk.l_horizon",
                     "u_recovery_formal_chk.l_replay_horizon"},
                    "they compare the written horizon with the checker's own copy of the latched one");
  run.state.write(horizon, value);
  bench.top()->eval();
  note("horizon %lu set to %lu in cycle %lu, target step %lu, alarm in cycle %lu", latched, early, bench.cycle(),
       rollback.target_step, rollback.alarm_cycle);
  run.run_until([&] { return bench.safe_state_seen(); }, 3000, "the escalation");
  bench.run(10);
  uint32_t wanted = bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbMismatch);
  uint32_t status = bench.read(reg(kFaultStatus)), first = bench.read(reg(kFaultFirst));
  if ((status & wanted) != wanted) fail("FAULT_STATUS 0x%05x lacks 0x%05x", status, wanted & ~status);
  if (first != wanted) fail("FAULT_FIRST 0x%05x, expected 0x%05x", first, wanted);
}

// No core flip passes the 400-cycle limit, because a full unwind with the restore beside it takes
// about 270 cycles and the slowest first instruction about 66 more. The controller's unwind-busy
// flop is set again once the unwind has finished, so the rollback waits for an unwind that never
// ends and must escalate by its cycle limit (rule 2).
void rollback_limit(Bench &bench) {
  Run run(bench);
  if (!run.start(kModeRecover)) return;
  run.state.collect();
  size_t busy = find_word(run.state, ".u_rb_ctl.unwind_busy_q");
  if (busy == run.state.words.size()) return;
  if (!run.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints")) return;
  bench.run(300);
  if (!run.alarm()) return;
  uint64_t alarm = run.alarm_cycle();
  bool seen = false;
  if (!run.run_until([&] {
        bool now = run.state.read(busy)[0] & 1;
        if (now) seen = true;
        return seen && !now;
      }, 400, "the end of the unwind"))
    return;
  bench.set_flipped({"u_recovery_formal_chk.l_restore_phase"},
                    "it ties the written unwind-busy flop to the unwind end that the checker has seen");
  run.state.write(busy, {1});
  bench.top()->eval();
  note("unwind busy set again in cycle %lu, alarm in cycle %lu", bench.cycle(), alarm);
  run.run_until([&] { return bench.safe_state_seen(); }, 1000, "the escalation");
  bench.run(10);
  uint32_t wanted = bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbLimit);
  uint32_t status = bench.read(reg(kFaultStatus)), first = bench.read(reg(kFaultFirst));
  if ((status & wanted) != wanted) fail("FAULT_STATUS 0x%05x lacks 0x%05x", status, wanted & ~status);
  if (first != wanted) fail("FAULT_FIRST 0x%05x, expected 0x%05x", first, wanted);
  if (bench.safe_state_seen() && (bench.safe_state_cycle() < alarm + kRecoveryLimit || bench.safe_state_cycle() > alarm + kRecoveryLimit + 4))
    fail("safe_state in cycle %lu, expected within 4 cycles after cycle %lu, 400 cycles after the alarm",
         bench.safe_state_cycle(), alarm + kRecoveryLimit);
}


Register rb_recovered("rb_recovered", recovered, 2000000);
Register rb_reaction_expiry("rb_reaction_expiry", reaction_expiry, 400000);
Register rb_window_rollback("rb_window_rollback", window_rollback, 400000);
Register rb_window_replay("rb_window_replay", window_replay, 400000);
Register rb_window_after_replay("rb_window_after_replay", window_after_replay, 400000);
Register rb_undo_uncorrectable("rb_undo_uncorrectable", undo_uncorrectable, 400000);
Register rb_replay_uncorrectable("rb_replay_uncorrectable", replay_uncorrectable, 400000);
Register rb_buffer_uncorrectable("rb_buffer_uncorrectable", buffer_uncorrectable, 400000);
Register rb_record_uncorrectable("rb_record_uncorrectable", record_uncorrectable, 400000);
Register rb_undo_corrected("rb_undo_corrected", undo_corrected, 600000);
Register rb_replay_corrected("rb_replay_corrected", replay_corrected, 600000);
Register rb_buffer_corrected("rb_buffer_corrected", buffer_corrected, 600000);
Register rb_record_corrected("rb_record_corrected", record_corrected, 600000);
Register rb_replay_mismatch("rb_replay_mismatch", replay_mismatch, 1000000);
Register rb_record_mismatch("rb_record_mismatch", record_mismatch, 400000);
Register rb_rst_interrupted("rb_rst_interrupted", rst_in_rollback, 400000);
Register rb_por_interrupted("rb_por_interrupted", por_in_rollback, 400000);
Register rb_replay_high_mark("rb_replay_high_mark", replay_high_mark, 1000000);
Register rb_replay_debug("rb_replay_debug", replay_debug, 2000000);
Register rb_replay_short("rb_replay_short", replay_short, 400000);
Register rb_limit("rb_limit", rollback_limit, 400000);
Register rb_first_wfi_wait("rb_first_wfi_wait", first_wfi_wait, 400000);
Register rb_first_access_slow("rb_first_access_slow", first_access_slow, 400000);
Register rb_unarmed_behind_response("rb_unarmed_behind_response", unarmed_behind_response, 600000);

}  // namespace
