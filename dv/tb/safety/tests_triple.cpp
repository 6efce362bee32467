#include <algorithm>

#include "recovery_watch.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index);

namespace {

constexpr uint32_t kIterations = 300;
constexpr uint32_t kReactCycles = 3000;
constexpr uint32_t kStatusRollbackBit = 1u << 3;
constexpr uint32_t kStatusReplayBit = 1u << 4;
constexpr uint32_t kStatusSelftestBusy = 1u << 6;
constexpr uint32_t kStatusTripleBit = 1u << 8;
constexpr uint32_t kStatusForwardBit = 1u << 9;

uint32_t bit(int source) { return 1u << source; }

bool in_dtcm(uint64_t address) { return address >= kDtcmBase && address < kDtcmBase + kTcmBytes; }

bool check_at(Bench &bench, uint32_t offset, uint64_t setup, uint32_t ignore, const char *what) {
  Bench::Result result = bench.access(false, reg(offset), 0, 0xF, setup);
  bool ok = result.error == result.expected_error && (result.data & ~ignore) == (result.expected_data & ~ignore);
  if (!ok)
    fail("%s: read of offset 0x%03x in cycle %lu gave 0x%08x, the model expects 0x%08x", what, offset, result.setup,
         result.data, result.expected_data);
  return ok;
}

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
  if (word("result", 1) != iterations || (iterations > 63 && word("result", 2) != stored))
    fail("result is %lu and 0x%lx, expected %u and 0x%lx", word("result", 1), word("result", 2), iterations, stored);
}

// A run of the safety program in triple-core mode. The model is fed from the main core as in lockstep
// mode, and in addition with the third core's own compare, the vote on every cycle in which the third
// core differs, the retire ports of the checker and the third core, and the undo log appends, two
// cycles after the DTCM accepts a store or AMO of the main core.
struct TripleRun {
  Bench &bench;
  std::unique_ptr<RecoveryWatch> watch;
  DesignState state;
  std::map<uint32_t, int> axi_issued;
  std::vector<int> word_lane;
  std::deque<std::vector<uint32_t>> main_history, checker_history;
  bool third_tracking = false;
  uint64_t third_fed = 0;
  bool main_fed = false;
  std::deque<std::pair<uint64_t, uint32_t>> appends;
  const Probe *ret_valid[3] = {}, *ret_step[3] = {}, *ret_rd_we[3] = {};
  const Probe *dmem_valid = nullptr, *dmem_ready = nullptr, *dmem_write = nullptr, *dmem_amo = nullptr,
              *dmem_addr = nullptr;
  std::vector<uint64_t> donor_writes;  // alarm cycles whose donor event wrote a register
  std::function<void(uint64_t)> on_resume;

  explicit TripleRun(Bench &bench) : bench(bench) {}
  ~TripleRun() {
    bench.monitors.clear();
    bench.axi().on_request = nullptr;
  }

  Recovery &model() { return *bench.model().recovery(); }
  const Recovery::RollbackResult &recovery() { return model().rollbacks().back(); }

  // MODE.TRIPLE takes effect at the release of a functional reset, so one follows the write
  bool enter_triple() {
    if (!bench.probes().has_third()) {
      fail("the design has no third core, so triple-core mode cannot run");
      return false;
    }
    bench.check_write(reg(kMode), 2, "MODE.TRIPLE");
    bench.rst_assert();
    bench.run(6);
    bench.rst_release();
    bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the functional reset");
    bench.run(2);
    if (!(bench.read(reg(kStatus)) & kStatusTripleBit)) {
      fail("STATUS.TRIPLE clear after MODE.TRIPLE and a functional reset");
      return false;
    }
    return bench.model().triple();
  }

  // monitors attached before start stay, so a compare of the safety outputs covers the whole run
  bool start(ProgramMode mode, uint32_t iterations = kIterations, const std::function<void()> &before_run = nullptr) {
    bench.axi().clear_end();
    bench.axi().clear_log();
    bench.track_divergence(false);
    bench.power_on();
    bench.clear_divergence();
    if (!bench.model().recovery()) {
      fail("the design has no rollback path, so triple-core mode cannot recover");
      return false;
    }
    if (!enter_triple()) return false;
    watch.reset(new RecoveryWatch(bench));
    if (!watch->ready()) return false;
    model().set_performed_stores(true);
    attach();
    axi_issued.clear();
    bench.axi().on_request = [this](bool, uint32_t address, int, uint64_t, uint64_t) { axi_issued[address]++; };
    bool ok = boot_program(bench, mode, [&] {
      bench.set_word(program(), "iterations", iterations);
      bench.check_write(reg(kFaultIrqEn), 2, "setup");
      bench.check_write(reg(kReactTimeout), kReactCycles, "setup");
      bench.check_write(reg(kCkptInterval), 256, "setup");
      if (before_run) before_run();
    });
    bench.track_divergence(true);
    third_tracking = true;
    return ok;
  }

  void attach() {
    CoreProbes &probes = bench.probes();
    for (int core = 0; core < 3; core++) {
      ret_valid[core] = bench.core_signal(core, "ret_valid");
      ret_step[core] = bench.core_signal(core, "ret_step");
      ret_rd_we[core] = bench.core_signal(core, "ret_rd_we");
    }
    dmem_valid = bench.core_signal(0, "dmem_req_valid");
    dmem_ready = bench.core_signal(0, "dmem_req_ready");
    dmem_write = bench.core_signal(0, "dmem_req_write");
    dmem_amo = bench.core_signal(0, "dmem_req_amo");
    dmem_addr = bench.core_signal(0, "dmem_req_addr");
    word_lane.clear();
    for (const Probe &probe : probes.outputs[kCoreThird])
      for (int w = 0; w < (probe.width + 31) / 32; w++) word_lane.push_back(output_lane(probe.name));

    // the first main/checker divergence of each stretch goes to the model with its age
    bench.monitors.push_back([this] {
      if (!bench.diverged()) {
        main_fed = false;
        return;
      }
      if (main_fed) return;
      main_fed = true;
      bench.model().divergence(unsigned(bench.cycle() - bench.divergence_cycle()));
    });
    bench.monitors.push_back([this] { sample(); });
    watch->on_resume = [this](uint64_t cycle) {
      main_history.clear();
      checker_history.clear();
      third_fed = 0;
      third_tracking = true;
      bench.track_divergence(true);
      if (on_resume) on_resume(cycle);
    };
  }

  void sample() {
    if (bench.functional_in_reset()) {
      main_history.clear();
      checker_history.clear();
      appends.clear();
      return;
    }
    uint64_t cycle = bench.cycle();
    for (int core = kCoreChecker; core <= kCoreThird; core++)
      if (bench.value(ret_valid[core])) model().core_retire(core, cycle, bench.value(ret_step[core]));

    // undo log appends of the main core's DTCM stores and AMOs
    if (bench.value(dmem_valid) && bench.value(dmem_ready) && (bench.value(dmem_write) || bench.value(dmem_amo)) &&
        in_dtcm(bench.value(dmem_addr)))
      appends.push_back({cycle + 2, uint32_t(bench.value(dmem_addr) - kDtcmBase) >> 3});
    while (!appends.empty() && appends.front().first <= cycle) {
      model().store(appends.front().first, appends.front().second, 0);
      appends.pop_front();
    }

    // the main/checker compare ends with the compares made in the cycle of a third-core alarm
    if (third_fed && cycle == third_fed + 2) bench.track_divergence(false);

    // the model takes a main/checker alarm before this sample, and the vote of the alarm cycle still counts
    bool recovering = model().deciding() || model().in_rollback();
    bool alarm_cycle = recovering && !model().rollbacks().empty() && recovery().alarm_cycle == cycle;
    if (recovering && !alarm_cycle) third_tracking = false;
    if (!third_tracking) {
      main_history.clear();
      checker_history.clear();
      return;
    }
    std::vector<uint32_t> main, checker, third;
    CoreProbes &probes = bench.probes();
    for (const Probe &probe : probes.outputs[kCoreMain]) probes.read_words(probe, main);
    for (const Probe &probe : probes.outputs[kCoreChecker]) probes.read_words(probe, checker);
    for (const Probe &probe : probes.outputs[kCoreThird]) probes.read_words(probe, third);
    main_history.push_back(main);
    checker_history.push_back(checker);
    if (main_history.size() > 5) main_history.pop_front();
    if (checker_history.size() > 3) checker_history.pop_front();
    if (main_history.size() < 5 || checker_history.size() < 3) return;

    // the vote on the third core's outputs of this cycle
    const std::vector<uint32_t> &old_main = main_history.front(), &old_checker = checker_history.front();
    bool lane_main[kLanes], lane_checker[kLanes];
    for (int lane = 0; lane < kLanes; lane++) lane_main[lane] = lane_checker[lane] = true;
    for (size_t w = 0; w < third.size() && w < word_lane.size(); w++) {
      if (third[w] != old_main[w]) lane_main[word_lane[w]] = false;
      if (third[w] != old_checker[w]) lane_checker[word_lane[w]] = false;
    }
    Recovery::Vote vote;
    bool covered = true;
    for (int lane = 0; lane < kLanes; lane++) {
      vote.main = vote.main && lane_main[lane];
      vote.check = vote.check && lane_checker[lane];
      covered = covered && (lane_main[lane] || lane_checker[lane]);
    }
    vote.split = covered && !vote.main && !vote.check;
    if (!vote.main || !vote.check) model().vote(cycle, vote);

    // where the main core and the checker agree, a different third core raises its own alarm
    if (old_main == old_checker && third != old_main && !third_fed) {
      third_fed = cycle;
      note("third core output differs in cycle %lu", cycle);
      bench.model().third_divergence(0);
    }
    if (third_fed && cycle == third_fed + 2 && bench.value(ret_rd_we[kCoreChecker])) donor_writes.push_back(cycle);
    if (alarm_cycle) third_tracking = false;
  }

  bool flip_gpr(int core, int index, int position) {
    std::string name = bench.probes().scope[core] + ".u_regfile.rf_gpr[" + std::to_string(index) + "]";
    std::vector<Probe> &probes = bench.probes().state[core];
    for (size_t i = 0; i < probes.size(); i++) {
      if (probes[i].name != name) continue;
      bench.set_flipped();
      bench.probes().flip(core, i, position);
      bench.top()->eval();
      return true;
    }
    fail("vpi: no register file word %s", name.c_str());
    return false;
  }

  // a core state flop by the end of its name, flipped in the current cycle
  bool flip_state(int core, const std::string &suffix, int position) {
    std::vector<Probe> &probes = bench.probes().state[core];
    for (size_t i = 0; i < probes.size(); i++) {
      const std::string &name = probes[i].name;
      if (name.size() < suffix.size() || name.compare(name.size() - suffix.size(), suffix.size(), suffix) != 0)
        continue;
      std::vector<uint32_t> before, after;
      bench.probes().read_words(probes[i], before);
      bench.set_flipped();
      bench.probes().flip(core, i, position);
      bench.top()->eval();
      bench.probes().read_words(probes[i], after);
      if (before == after) {
        fail("vpi: %s does not keep a flip", name.c_str());
        return false;
      }
      note("flipped %s bit %d in cycle %lu", name.c_str(), position, bench.cycle());
      return true;
    }
    fail("vpi: no flop of the %s core named *%s", core_name(core), suffix.c_str());
    return false;
  }

  size_t recoveries() { return model().rollbacks().size(); }

  bool wait_alarm(size_t before, const char *what) {
    return bench.run_until([&] { return recoveries() > before || model().phase() == Recovery::kFailed; }, 60, what);
  }

  bool wait_first_retirement() {
    if (model().rollbacks().empty()) return false;
    return bench.run_until(
        [&] { return model().rollbacks().back().first_retire_cycle || model().phase() == Recovery::kFailed; }, 3000,
        "the first retirement after the recovery");
  }

  // STATUS against the model in every other cycle from the alarm to the first retirement
  void watch_status(const char *what) {
    uint64_t alarm = recovery().alarm_cycle;
    while (!recovery().first_retire_cycle && bench.cycle() < alarm + 3000 && !bench.safe_state_seen() &&
           model().phase() != Recovery::kFailed)
      check_at(bench, kStatus, 0, kStatusReplayBit | kStatusSelftestBusy, what);
  }

  // the registers of a completed recovery against the model, then the acknowledge
  void expect_recovered(const char *what) {
    bench.run(4);
    if (bench.safe_state_seen()) {
      fail("%s: safe_state in cycle %lu, FAULT_STATUS 0x%06x", what, bench.safe_state_cycle(),
           bench.read(reg(kFaultStatus)));
      return;
    }
    if (!model().escalations().empty())
      fail("%s: the model escalates by rule %d (%s)", what, model().escalations()[0].rule,
           model().escalations()[0].reason.c_str());
    for (uint32_t offset : {kFaultStatus, kFaultFirst, kRollbackCount, kAlarmCount, kForwardStatus, kForwardCountMain,
                            kForwardCountCheck, kForwardCountThird, kCkptCount})
      bench.check_read(reg(offset), what);
    if (bench.check_read(reg(kLastRecovery), what)) {
      uint32_t time = bench.read(reg(kLastRecovery));
      note("%s: recovery time %u cycles", what, time);
      if (time > kRecoveryLimit) fail("%s: recovery time %u cycles, above 400", what, time);
    }
    bench.check_write(reg(kFaultAck), 1, "FAULT_ACK");
    bench.check_write(reg(kFaultStatus), bit(cw_tlm::kFaultRecovered) | bit(cw_tlm::kFaultForward), "clear the recovery bits");
  }

  void expect_escalation(int rule, uint32_t wanted, const char *what) {
    bench.run(20);
    if (!bench.safe_state_seen()) fail("%s: no safe_state", what);
    if (model().escalations().empty())
      fail("%s: the model does not escalate", what);
    else if (model().escalations()[0].rule != rule)
      fail("%s: the model escalates by rule %d, expected %d", what, model().escalations()[0].rule, rule);
    else if (bench.safe_state_cycle() < model().escalations()[0].cycle + 1 ||
             bench.safe_state_cycle() > model().escalations()[0].cycle + (rule == 1 ? 2 : 1))
      // the specification gives no cycle for an escalation by rule 1, so it may follow the alarm by one,
      // as in the lockstep window tests
      fail("%s: safe_state in cycle %lu, the model escalates in %lu", what, bench.safe_state_cycle(),
           model().escalations()[0].cycle);
    uint32_t status = bench.read(reg(kFaultStatus));
    if ((status & wanted) != wanted) fail("%s: FAULT_STATUS 0x%06x lacks 0x%06x", what, status, wanted & ~status);
    bench.check_read(reg(kFaultStatus), what);
    bench.check_read(reg(kFaultFirst), what);
    watch->finish(what);
  }

  void finish(uint32_t iterations, const char *what) {
    bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 600000, "the end of the program");
    if (bench.axi().end_code()) fail("%s: program ended with code 0x%lx", what, bench.axi().end_code());
    if (bench.safe_state_seen())
      fail("%s: safe state in cycle %lu, FAULT_FIRST 0x%06x, FORWARD_STATUS 0x%02x", what, bench.safe_state_cycle(),
           bench.read(reg(kFaultFirst)), bench.read(reg(kForwardStatus)));
    bench.check_read(reg(kFaultStatus), what);
    bench.check_read(reg(kCkptCount), what);
    if (iterations) expect_program_results(bench, iterations);
    watch->finish(what);
  }
};

// a flip in one register of one core, then a forward recovery with that core outvoted
void forward_from_flip(Bench &bench, int core, const char *what) {
  compare_safety_outputs(bench);
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 3; }, 60000, "three checkpoints");
  bench.run(150);
  size_t before = run.recoveries();
  if (!run.flip_gpr(core, 26, 3)) return;
  if (!run.wait_alarm(before, "the alarm after the flip")) return;
  run.watch_status(what);
  if (!run.wait_first_retirement()) return;
  const Recovery::RollbackResult &recovery = run.recovery();
  if (!recovery.forward || recovery.minority != core)
    fail("%s: the model predicts %s with minority %d (fallback %d), expected a forward recovery outvoting the %s core",
         what, recovery.forward ? "a forward recovery" : "a rollback", recovery.minority, recovery.fallback,
         core_name(core));
  note("%s: alarm in %lu, flush in %lu, first retirement in %lu, recovery point at step %lu, %zu entries unwound",
       what, recovery.alarm_cycle, recovery.flush_cycle, recovery.first_retire_cycle, recovery.point_step,
       recovery.unwound.size());
  run.expect_recovered(what);
  run.finish(kIterations, what);
}

void forward_main(Bench &bench) { forward_from_flip(bench, kCoreMain, "forward recovery from a main core flip"); }
void forward_checker(Bench &bench) { forward_from_flip(bench, kCoreChecker, "forward recovery from a checker flip"); }
void forward_third(Bench &bench) { forward_from_flip(bench, kCoreThird, "forward recovery from a third-core flip"); }

// The main core's AMO request is changed in the cycle the DTCM takes it: its operand (the merged
// result), its word address, or its valid (the write dropped). The divergent output is the request
// itself, so C is the request cycle, the AMO retires in C+3 and its merge write, appended in C+2,
// belongs to an instruction past P and is unwound. The island recovers forward with the main core
// outvoted, unless an entry appended in C or C+1 counts in P's position (fallback 5). The model
// decides from the append cycles which one applies, and the DTCM ends as without the fault.
void amo_flip(Bench &bench, const char *suffix, int position, const char *what, bool dropped = false) {
  compare_safety_outputs(bench);
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 2; }, 60000, "two checkpoints");
  bench.run(100);
  const Probe *amo = bench.core_signal(0, "dmem_req_amo");
  const Probe *valid = bench.core_signal(0, "dmem_req_valid");
  if (!run.bench.run_until([&] { return bench.value(valid) && bench.value(amo); }, 2000, "an AMO request")) return;
  size_t before = run.recoveries();
  if (dropped)
    bench.set_flipped({"u_cw_core_chk.dmem_zero_a", "u_top_chk.a_flush_tcm_idle"},
                      "the main core keeps the fields of the request whose valid is cleared, and the checker's copy "
                      "of the request, which the TCM never saw, is never answered before the checker's flush");
  if (!run.flip_state(kCoreMain, suffix, position)) return;
  if (!run.wait_alarm(before, "the alarm after the AMO flip")) return;
  run.watch_status(what);
  if (!run.wait_first_retirement()) return;
  const Recovery::RollbackResult &recovery = run.recovery();
  note("%s: %s, fallback %d, minority %d, alarm in %lu, flush in %lu, %zu entries unwound", what,
       recovery.forward ? "forward" : "rollback", recovery.fallback, recovery.minority, recovery.alarm_cycle,
       recovery.flush_cycle, recovery.unwound.size());
  if (recovery.forward ? recovery.minority != kCoreMain : recovery.fallback != kFallbackDtcmWrite)
    fail("%s: the model predicts %s, minority %d, fallback %d, expected a forward recovery outvoting the main core "
         "or fallback 5",
         what, recovery.forward ? "a forward recovery" : "a rollback", recovery.minority, recovery.fallback);
  run.expect_recovered(what);
  run.finish(kIterations, what);
}

void tc1_amo_result(Bench &bench) { amo_flip(bench, "u_mem.u_lsu.dreq_wdata_q", 2, "AMO result of the main core"); }
void tc1_merge_address(Bench &bench) { amo_flip(bench, "u_mem.u_lsu.dreq_addr_q", 5, "AMO merge address"); }
void tc1_merge_enable(Bench &bench) { amo_flip(bench, "u_mem.u_lsu.dreq_valid_q", 0, "AMO merge enable", true); }

// A word that the traffic program left in the AXI model's RAM, with enough bits set to be told from
// other data, and its address
bool distinctive_word(Bench &bench, uint32_t &address, uint64_t &value) {
  TripleRun run(bench);
  if (!run.start(kModeTraffic, 40)) return false;
  run.bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 200000, "the traffic program");
  std::map<uint32_t, uint64_t> last;
  for (const AxiAccess &access : bench.axi().log())
    if (access.write && access.size == 3 && access.addr >= kRamBase && access.addr < kRamBase + kRamBytes)
      last[access.addr] = access.data;
  for (const auto &item : last)
    if (__builtin_popcountll(item.second) >= 20 && __builtin_popcountll(item.second) <= 44) {
      address = item.first;
      value = item.second;
      return true;
    }
  fail("the traffic program left no distinctive word in the AXI model's RAM");
  return false;
}

// Every register outside the cores in the lockstep pair that carries a device load's data, in the
// first cycle it carries it, is flipped in a run of its own. The checker's skew and the third core's
// delay share no flop, so one core is outvoted or the island rolls back, and the load returns the
// word in the end.
void tc2_delay_stages(Bench &bench) {
  uint32_t address = 0;
  uint64_t pattern = 0;
  if (!distinctive_word(bench, address, pattern)) return;
  note("device load of 0x%016lx from 0x%08x", pattern, address);
  auto set_argument = [&] { bench.set_word(program(), "argument", address); };
  struct Carrier {
    std::string name;
    uint64_t cycle;  // counted from RUN
    int offset;      // bit position of the data in the register
  };
  std::vector<Carrier> carriers;
  uint64_t retired = 0;  // cycle, counted from RUN, in which the main core retires the load
  auto find_pattern = [&](const std::vector<uint32_t> &value, int width) {
    for (int offset = 0; offset + 64 <= width; offset++) {
      uint64_t chunk = 0;
      for (int b = 0; b < 64; b++) chunk |= uint64_t((value[(offset + b) / 32] >> ((offset + b) % 32)) & 1) << b;
      if (chunk == pattern) return offset;
    }
    return -1;
  };
  {
    TripleRun run(bench);
    if (!run.start(kModeLoadWord, 1, set_argument)) return;
    run.state.collect();
    std::vector<size_t> registers;
    for (size_t i : run.state.plain_registers())
      if (run.state.words[i].name.find(".u_pair.") != std::string::npos && run.state.words[i].width >= 64)
        registers.push_back(i);
    const Probe *response = bench.core_signal(0, "dev_rsp_valid");
    const Probe *data = bench.core_signal(0, "dev_rsp_rdata");
    const Probe *ret_valid = bench.core_signal(0, "ret_valid");
    const Probe *ret_data = bench.core_signal(0, "ret_rd_data");
    uint64_t first = 0;
    bench.monitors.push_back([&] {
      if (!first && bench.value(response) && bench.value(data) == pattern) first = bench.cycle();
      if (!retired && bench.value(ret_valid) && bench.value(ret_data) == pattern)
        retired = bench.cycle() - bench.run_cycle();
    });
    if (!run.bench.run_until([&] { return first != 0; }, 20000, "the device load response")) return;
    for (int cycle = 0; cycle < 9; cycle++) {
      for (size_t i : registers) {
        const std::string &name = run.state.words[i].name;
        bool known = false;
        for (const Carrier &carrier : carriers) known |= carrier.name == name;
        int offset = known ? -1 : find_pattern(run.state.read(i), run.state.words[i].width);
        if (offset >= 0) carriers.push_back({name, bench.cycle() - bench.run_cycle(), offset});
      }
      bench.run(1);
    }
  }
  if (carriers.empty()) {
    fail("no register of the lockstep pair carries the load data");
    return;
  }
  note("%zu stages carry the load data", carriers.size());
  for (size_t k = 0; k < carriers.size(); k++) {
    TripleRun run(bench);
    if (!run.start(kModeLoadWord, 1, set_argument)) return;
    run.state.collect();
    const Carrier &carrier = carriers[k];
    const char *name = carrier.name.c_str();
    size_t index = run.state.words.size();
    for (size_t i = 0; i < run.state.words.size(); i++)
      if (run.state.words[i].name == carrier.name) index = i;
    if (index == run.state.words.size()) {
      fail("vpi: %s not found again", name);
      continue;
    }

    // The same cycle of the load as in the discovery run, counted from RUN. A stage flop of the main
    // core's output delay is shared by the main/checker compare and the vote against the main core, so a flip
    // there makes the main core look divergent in the cycle it retired the load, to both compares, while
    // every core holds the right value.
    // A stage flop of the vote delays of the main core or the checker feeds one vote compare only, so
    // the third core looks divergent when it drives that program cycle's outputs, four cycles after the
    // main core, and the third-core alarm follows.
    uint64_t when = bench.run_cycle() + carrier.cycle;
    bool shared = carrier.name.find(".u_main_skew.g_stage[") != std::string::npos;
    bool vote_only = carrier.name.find(".u_main_vote_skew.g_stage[") != std::string::npos ||
                     carrier.name.find(".u_check_vote_skew.g_stage[") != std::string::npos;
    bool flipped = false;
    bool held = false;
    bench.monitors.push_back([&] {
      if (!flipped && bench.cycle() == when) {
        flipped = true;
        held = find_pattern(run.state.read(index), run.state.words[index].width) == carrier.offset;
        if (!held) {
          fail("%s does not hold the load data in cycle %lu as in the first run", name, bench.cycle());
          return;
        }
        if (carrier.name.find(".u_check_skew.g_stage[") != std::string::npos)
          bench.set_flipped({"u_pair_chk.a_checker_inputs"}, "it compares the checker's inputs with the main core's");
        else if (shared)
          bench.set_flipped({"u_pair_chk.a_main_outputs"}, "it compares the delayed main outputs with the main core's");
        else
          bench.set_flipped();
        run.state.flip(index, carrier.offset + 17);
        bench.top()->eval();
        note("flipped bit %d of the load data in %s in cycle %lu", 17, name, bench.cycle());
        if (shared && retired) {
          uint64_t divergence = bench.run_cycle() + retired;
          Recovery::Vote vote;
          vote.main = false;
          run.model().vote(divergence + 4, vote);
          bench.model().divergence(unsigned(bench.cycle() - divergence));
        }
      }
      if (vote_only && held && retired && bench.cycle() == bench.run_cycle() + retired + 4) {
        run.third_fed = bench.cycle();
        bench.model().third_divergence(0);
      }
    });
    run.bench.run_until([&] { return flipped; }, 20000, "the stage flip");
    run.bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 100000, "the end of the program");
    if (bench.safe_state_seen()) {
      fail("%s: safe state after a flip of the load data", name);
      continue;
    }
    uint64_t loaded = uint64_t(read_dtcm(bench, "result", 0)) | uint64_t(read_dtcm(bench, "result", 1)) << 32;
    if (loaded != pattern) fail("%s: the load returned 0x%lx, expected 0x%lx", name, loaded, pattern);
    for (const Recovery::RollbackResult &recovery : run.model().rollbacks())
      note("%s: %s, minority %d, fallback %d", name, recovery.forward ? "forward" : "rollback", recovery.minority,
           recovery.fallback);
    for (uint32_t offset : {kFaultStatus, kAlarmCount, kRollbackCount, kForwardStatus}) bench.check_read(reg(offset), name);
    run.watch->finish(name);
  }
}

// Third-core flips at several points of the loop, so that in one of them the checker's donor event
// writes a register. Forward recovery from the checker, no escalation, results as without the fault.
void tc3_third_flips(Bench &bench) {
  int with_write = 0;
  for (int offset = 0; offset < 8; offset++) {
    TripleRun run(bench);
    if (!run.start(kModeRecover)) return;
    run.bench.run_until([&] { return run.watch->taps.size() >= 2; }, 60000, "two checkpoints");
    bench.run(100 + offset);
    size_t before = run.recoveries();
    if (!run.flip_gpr(kCoreThird, 26, offset)) return;
    if (!run.wait_alarm(before, "the third-core alarm")) return;
    if (!run.wait_first_retirement()) return;
    const Recovery::RollbackResult &recovery = run.recovery();
    if (!recovery.forward || recovery.minority != kCoreThird || !recovery.third_alarm)
      fail("flip %d: the model predicts no forward recovery from the checker", offset);
    with_write += !run.donor_writes.empty();
    run.expect_recovered("third-core flip");
    run.finish(kIterations, "third-core flip");
    if (failure_count()) return;
  }
  note("%d of 8 flips with a register write in the donor event", with_write);
  if (!with_write) fail("no flip met a register write of the checker in the third-core alarm cycle");
}

// A fault hit once per loop iteration: the first alarm recovers forward, and the second, before a
// checkpoint tapped after the resume is validated, escalates by rule 1.
void tc4_repeated_fault(Bench &bench) {
  TripleRun run(bench);
  if (!run.start(kModeRecover, 600)) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 3; }, 60000, "three checkpoints");
  bench.run(120);
  uint64_t again = 0;
  run.on_resume = [&](uint64_t cycle) { again = cycle + 40; };
  size_t before = run.recoveries();
  if (!run.flip_gpr(kCoreMain, 26, 3)) return;
  if (!run.wait_alarm(before, "the first alarm")) return;
  if (!run.bench.run_until([&] { return again != 0; }, 3000, "the resume")) return;
  run.bench.run_until([&] { return bench.cycle() >= again; }, 100, "the second hit");
  if (!run.recovery().forward) fail("first alarm did not recover forward in the model");
  if (!run.model().window_open()) fail("the model closed the window before the second hit");
  run.flip_gpr(kCoreMain, 26, 3);
  note("second flip in cycle %lu, resume in %lu", bench.cycle(), again - 40);
  bool alarm_high = false, third_high = false;
  bench.monitors.push_back([&] {
    bool alarm = bench.value(&bench.probes().alarm), third = bench.value(&bench.probes().third_alarm);
    if (alarm && !alarm_high) note("cmp_alarm rises in cycle %lu", bench.cycle());
    if (third && !third_high) note("cmp_third_alarm rises in cycle %lu", bench.cycle());
    alarm_high = alarm;
    third_high = third;
  });
  run.bench.run_until([&] { return bench.safe_state_seen(); }, 200, "the escalation");
  run.expect_escalation(1, bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbWindow), "second hit inside the recovery window");
}

// main core and checker flipped differently in the same program cycle, so the third core agrees with
// neither and the island rolls back with fallback 1
void no_majority(Bench &bench) {
  compare_safety_outputs(bench);
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 3; }, 60000, "three checkpoints");
  bench.run(150);
  size_t before = run.recoveries();
  if (!run.flip_gpr(kCoreMain, 26, 3)) return;
  bench.run(2);
  if (!run.flip_gpr(kCoreChecker, 26, 9)) return;
  if (!run.wait_alarm(before, "the alarm")) return;
  run.watch_status("no majority");
  if (!run.wait_first_retirement()) return;
  if (run.recovery().forward || run.recovery().fallback != kFallbackNoMajority)
    fail("no majority: the model predicts fallback %d", run.recovery().fallback);
  run.expect_recovered("no majority");
  run.finish(kIterations, "no majority");
}

// both alarms in one cycle: a plain rollback with fallback 2 and ALARM_COUNT two
void both_alarms(Bench &bench) {
  compare_safety_outputs(bench);
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 3; }, 60000, "three checkpoints");
  bench.run(150);
  size_t before = run.recoveries();
  if (!run.flip_gpr(kCoreMain, 26, 3)) return;
  bench.run(2);
  if (!run.flip_gpr(kCoreThird, 27, 5)) return;
  if (!run.wait_alarm(before, "the alarms")) return;
  run.watch_status("both alarms");
  if (!run.wait_first_retirement()) return;
  if (run.recovery().forward || run.recovery().fallback != kFallbackBothAlarms)
    fail("both alarms: the model predicts fallback %d", run.recovery().fallback);
  run.expect_recovered("both alarms");
  run.finish(kIterations, "both alarms");
}

// One bit of the copy of the recovery point is flipped after the copy is written in T+3: the PC word
// of the CSR buffer that took the donor's tap, or the shadow word written from the donor event. The
// restore corrects the word and reports LOG_CORR in the cycle it checks that word, the restored cores
// take the corrected value, so their signatures and the agreeing core's equal the fold of the
// restored words and the forward recovery completes without a fallback.
bool copy_flip(Bench &bench, bool shadow, int offset) {
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return false;
  run.state.collect();
  std::vector<size_t> candidates;
  for (size_t i = 0; i < run.state.words.size(); i++) {
    const std::string &name = run.state.words[i].name;
    bool buffer = name.find("u_ckpt.u_csr.g_buffer[") != std::string::npos && name.size() > 7 &&
                  name.compare(name.size() - 7, 7, "codes_q") == 0;
    bool view = name.find("u_shadow.g_reg[") != std::string::npos && run.state.words[i].width == 72;
    if (shadow ? view : buffer) candidates.push_back(i);
  }
  if (candidates.empty()) {
    fail("vpi: no %s storage found", shadow ? "register shadow" : "checkpoint buffer");
    return false;
  }
  run.bench.run_until([&] { return run.watch->taps.size() >= 3; }, 60000, "three checkpoints");
  bench.run(150 + offset);
  size_t before = run.recoveries();
  if (!run.flip_gpr(kCoreMain, 26, 3)) return false;
  if (!run.wait_alarm(before, "the alarm")) return false;
  uint64_t alarm = run.recovery().alarm_cycle;
  run.bench.run_until([&] { return bench.cycle() >= alarm + 2; }, 10, "the decision");
  DesignState::Snapshot old_copy = run.state.snapshot(candidates);
  run.bench.run_until([&] { return bench.cycle() >= alarm + 4; }, 10, "the copy");
  std::vector<size_t> written = changed_words(old_copy, run.state.snapshot(candidates), candidates);
  if (!run.recovery().forward || run.recovery().point_reused) {
    fail("%s flip: the model predicts %s, so nothing is copied", shadow ? "shadow" : "buffer",
         run.recovery().forward ? "a reused checkpoint as the recovery point" : "no forward recovery");
    return false;
  }
  if (written.size() != 1) {
    if (shadow && written.empty()) {
      note("offset %d: the donor event writes no register", offset);
      return false;
    }
    fail("%s flip: %zu words written by the copy, expected one", shadow ? "shadow" : "buffer", written.size());
    return false;
  }
  const StorageWord &word = run.state.words[written[0]];
  int restore_word = 0, position = 9;
  if (shadow) {
    size_t at = word.name.find("u_shadow.g_reg[");
    restore_word = std::atoi(word.name.c_str() + at + 15);
  }
  bench.set_flipped({"u_recovery_formal_chk.a_restore_word"},
                    "it compares the restored codeword with one coded from the checker's copy of the tap");
  run.state.flip(written[0], position);
  bench.top()->eval();
  run.model().flip_buffer(false, 1, restore_word);
  note("flipped bit %d of %s in cycle %lu, restore word %d", position, word.name.c_str(), bench.cycle(), restore_word);

  const char *what = shadow ? "shadow word of the donor event" : "CSR buffer word of the recovery point";
  run.watch_status(what);
  if (!run.wait_first_retirement()) return true;
  const Recovery::RollbackResult &recovery = run.recovery();
  if (!recovery.forward || recovery.minority != kCoreMain)
    fail("%s: the model predicts %s (fallback %d), expected a forward recovery outvoting the main core", what,
         recovery.forward ? "a forward recovery" : "a rollback", recovery.fallback);
  bench.run(10);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (!(status & bit(cw_tlm::kFaultLogCorr))) fail("%s: FAULT_STATUS 0x%06x without LOG_CORR", what, status);
  if (status & bit(cw_tlm::kFaultRecovered)) fail("%s: FAULT_STATUS 0x%06x shows a rollback", what, status);
  bench.check_read(reg(kCorrCount), what);
  run.expect_recovered(what);
  run.finish(kIterations, what);
  return true;
}

void copy_word_flip(Bench &bench) {
  copy_flip(bench, false, 0);
  if (failure_count()) return;
  for (int offset = 0; offset < 8; offset++) {
    if (copy_flip(bench, true, offset) || failure_count()) return;
  }
  fail("no donor event with a register write in 8 tries");
}

// The donor is changed while frozen, after its outputs of the alarm cycle were compared and before
// its state tap is copied. The fold of the restored words then differs from the signature of the core
// that agreed with the donor, so the check before the resume falls back (4), and the rollback restores
// the newest checkpoint.
void donor_copy_flip(Bench &bench) {
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return;
  const Probe *donor = bench.core_signal(kCoreThird, "u_csr.mscratch_q");
  const Probe *restored = bench.core_signal(kCoreMain, "u_csr.mscratch_q");
  if (!donor || !restored) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 3; }, 60000, "three checkpoints");
  bench.run(150);
  size_t before = run.recoveries();
  if (!run.flip_gpr(kCoreMain, 26, 3)) return;
  if (!run.wait_alarm(before, "the alarm")) return;
  uint64_t at_alarm = bench.value(donor);
  bench.run(1);
  if (!run.flip_state(kCoreThird, "u_csr.mscratch_q", 7)) return;
  run.model().signature_mismatch();
  if (!run.wait_first_retirement()) return;
  uint64_t after = bench.value(restored);
  bench.run(20);
  uint32_t status = bench.read(reg(kForwardStatus));
  if (((status >> 4) & 7) != kFallbackSignature)
    fail("donor flipped before its tap: FORWARD_STATUS 0x%02x, no fallback 4, restored mscratch 0x%lx, the donor's "
         "at the alarm 0x%lx",
         status, after, at_alarm);
  run.expect_recovered("donor copy flip");
  run.finish(kIterations, "donor copy flip");
}

// A flop of comparator A's vote path is flipped outside any alarm: its registered vote results, or the
// registered mismatch of one lane of a vote compare set. The comparators then disagree on a vote
// result, which is a comparator pair fault. The pair fault is registered one cycle after the vote
// results, and CMP_PAIR and safe_state follow one cycle later.
void vote_flip(Bench &bench, std::initializer_list<const char *> parts, uint64_t delay, const char *what) {
  TripleRun run(bench);
  if (!run.start(kModeTraffic, 1000000, [&] { bench.check_write(reg(kSelftestPeriod), 0, "SELFTEST_PERIOD"); }))
    return;
  run.state.collect();
  size_t target = run.state.words.size();
  for (size_t i = 0; i < run.state.words.size() && target == run.state.words.size(); i++) {
    bool match = true;
    for (const char *part : parts) match = match && run.state.words[i].name.find(part) != std::string::npos;
    if (match) target = i;
  }
  if (target == run.state.words.size()) {
    std::string wanted;
    for (const char *part : parts) wanted += std::string(" ") + part;
    fail("%s: no storage word named with%s", what, wanted.c_str());
    return;
  }
  bench.run(3000);
  if (bench.safe_state_seen() || (bench.read(reg(kFaultStatus)) & kFaultMask)) {
    fail("%s: fault before the flip, FAULT_STATUS 0x%06x", what, bench.read(reg(kFaultStatus)));
    return;
  }
  bench.set_flipped({"a_vote_pair_valid", "a_vote_main", "a_vote_check", "a_vote_split", "a_third_alarm",
                     "a_third_alarm_cause", "a_pair_valid"},
                    "a vote flop of one comparator is flipped with no difference behind it");
  run.state.flip(target, 0);
  bench.top()->eval();
  uint64_t flipped = bench.cycle();
  note("%s: flipped %s bit 0 in cycle %lu", what, run.state.words[target].name.c_str(), flipped);
  bench.run(40);
  if (!bench.safe_state_seen())
    fail("%s: no safe_state", what);
  else if (bench.safe_state_cycle() != flipped + delay)
    fail("%s: safe_state in cycle %lu, expected %lu", what, bench.safe_state_cycle(), flipped + delay);
  uint32_t status = bench.read(reg(kFaultStatus));
  uint32_t first = bench.read(reg(kFaultFirst));
  if (!(status & bit(cw_tlm::kFaultCmpPair))) fail("%s: FAULT_STATUS 0x%06x without CMP_PAIR", what, status);
  if (first != bit(cw_tlm::kFaultCmpPair)) fail("%s: FAULT_FIRST 0x%06x, expected CMP_PAIR alone", what, first);
}

void vote_result_flip(Bench &bench) {
  vote_flip(bench, {".u_cmp.", "g_side[0]", "g_vote", "vote_q"}, 2, "vote result of comparator A");
}

void vote_lane_flip(Bench &bench) {
  vote_flip(bench, {".u_cmp.", "g_side[0]", "g_vote", "u_lane_third_", "lane_mismatch_q"}, 3,
            "vote lane of comparator A");
}

// A device load committed and still outstanding at the alarm. The recovery point reuses the load's
// checkpoint, the re-executed load is answered from the record, and the device sees one read.
void outstanding_at_alarm(Bench &bench) {
  TripleRun run(bench);
  if (!run.start(kModeSlowLoads, 3)) return;
  if (!run.bench.run_until([&] { return run.model().commit_cycle() != 0; }, 20000, "a committed slow load")) return;
  bench.run(30);
  size_t before = run.recoveries();
  if (!run.flip_gpr(kCoreMain, 26, 3)) return;
  if (!run.wait_alarm(before, "the alarm")) return;
  run.watch_status("outstanding load");
  if (!run.wait_first_retirement()) return;
  const Recovery::RollbackResult &recovery = run.recovery();
  if (!recovery.forward || !recovery.point_reused || !recovery.record_armed)
    fail("outstanding load: the model predicts forward %d, reuse %d, record armed %d", recovery.forward,
         recovery.point_reused, recovery.record_armed);
  run.expect_recovered("outstanding load");
  run.finish(0, "outstanding load");
  for (const auto &item : run.axi_issued)
    if (item.second != 1) fail("%d AXI requests to 0x%08x, expected one", item.second, item.first);
}

// Functional reset asserted at each step of a forward recovery: RB_INTERRUPTED, the mode and the
// forward registers kept, and the first register access after the reset served.
void reset_in_forward(Bench &bench) {
  struct Step {
    const char *name;
    int from;    // 0 the alarm, 1 the flush, 2 the resume
    int offset;
  };
  const Step steps[] = {{"T", 0, 0},     {"T+1", 0, 1},       {"decision", 0, 2},  {"tap", 0, 3},
                        {"flush", 1, 0}, {"unwind", 1, 5},    {"restore", 1, 30},  {"signature", 1, 69},
                        {"arm", 1, 71},  {"resume", 2, 0},    {"first", 2, 6}};
  for (const Step &step : steps) {
    TripleRun run(bench);
    if (!run.start(kModeRecover)) return;
    run.bench.run_until([&] { return run.watch->taps.size() >= 2; }, 60000, "two checkpoints");
    bench.run(120);
    size_t before = run.recoveries();
    run.flip_gpr(kCoreMain, 26, 3);
    if (!run.wait_alarm(before, "the alarm")) return;
    uint64_t base = run.recovery().alarm_cycle;
    if (step.from == 1) {
      if (!run.bench.run_until([&] { return run.recovery().flush_cycle != 0; }, 50, "the flush")) return;
      base = run.recovery().flush_cycle;
    } else if (step.from == 2) {
      size_t resumes = run.watch->resumes.size();
      if (!run.bench.run_until([&] { return run.watch->resumes.size() > resumes; }, 400, "the resume")) return;
      base = run.watch->resumes.back();
    }
    // rst_n falls four edges before the functional reset asserts
    uint64_t fall = base + step.offset >= 4 ? base + step.offset - 4 : base;
    if (bench.cycle() > fall) fall = bench.cycle();
    run.bench.run_until([&] { return bench.cycle() >= fall; }, 400, "the reset point");
    note("step %s: rst_n falls in cycle %lu, alarm in %lu", step.name, bench.cycle(), run.recovery().alarm_cycle);
    bench.rst_assert();
    bench.run(6);
    bench.rst_release();
    run.bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the reset");
    Bench::Result first = bench.access(false, reg(kStatus), 0, 0xF, bench.cycle() + 1);
    if (first.error || first.data != first.expected_data)
      fail("step %s: first STATUS read after the reset gave 0x%08x%s, the model expects 0x%08x", step.name, first.data,
           first.error ? " PSLVERR" : "", first.expected_data);
    if (!(first.data & kStatusTripleBit)) fail("step %s: triple-core mode lost in the functional reset", step.name);
    for (uint32_t offset : {kFaultStatus, kFaultFirst, kForwardStatus, kForwardCountMain, kMode, kLastRecovery})
      bench.check_read(reg(offset), step.name);
    if (failure_count()) return;
  }

  // a power-on reset in the middle of a forward recovery returns to lockstep mode
  TripleRun run(bench);
  if (!run.start(kModeRecover)) return;
  run.bench.run_until([&] { return run.watch->taps.size() >= 2; }, 60000, "two checkpoints");
  bench.run(120);
  size_t before = run.recoveries();
  run.flip_gpr(kCoreMain, 26, 3);
  if (!run.wait_alarm(before, "the alarm")) return;
  bench.run(20);
  bench.por_assert();
  bench.run(6);
  bench.por_release();
  uint64_t release = bench.cycle();
  Bench::Result early = bench.access(false, reg(kForwardStatus), 0, 0xF, release + 2);
  if (early.error || early.data != 3)
    fail("FORWARD_STATUS in the first cycle of the power-on domain is 0x%08x%s", early.data,
         early.error ? " PSLVERR" : "");
  bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the functional domain");
  for (uint32_t offset : {kStatus, kMode, kFaultStatus, kForwardCountMain}) bench.check_read(reg(offset), "after por");
  if (bench.read(reg(kStatus)) & kStatusTripleBit) fail("triple-core mode in effect after the power-on reset");
}

// MODE after the lock, with both mode bits, and while RUN is set
void mode_writes(Bench &bench) {
  bench.power_on();
  bench.check_write(reg(kMode), 3, "MODE with SPLIT and TRIPLE");
  bench.check_read(reg(kMode), "MODE after the refused write");
  bench.check_write(reg(kMode), 2, "MODE.TRIPLE");
  bench.check_read(reg(kStatus), "STATUS before the functional reset");
  bench.check_write(reg(kLock), kLockKey1, "lock key 1");
  bench.check_write(reg(kLock), kLockKey2, "lock key 2");
  bench.check_write(reg(kMode), 0, "MODE after the lock");
  bench.check_read(reg(kMode), "MODE after the lock");
  bench.rst_assert();
  bench.run(6);
  bench.rst_release();
  bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the reset");
  bench.check_read(reg(kStatus), "STATUS after the functional reset");
  if (!(bench.read(reg(kStatus)) & kStatusTripleBit)) fail("locked MODE.TRIPLE not in effect after the reset");
  bench.check_write(reg(kMode), 2, "MODE rewritten while locked");
  if (!boot_program(bench, kModeIdle)) return;
  bench.run(200);
  bench.check_write(reg(kMode), 0, "MODE while RUN is set");
  bench.check_read(reg(kMode), "MODE while RUN is set");
  bench.check_read(reg(kStatus), "STATUS while running in triple-core mode");
  bench.check_read(reg(kSelftestStatus), "SELFTEST_STATUS after the boot round of 42 steps");

  // unlocked, with triple-core mode in effect, a write that sets SPLIT is refused
  bench.power_on();
  bench.check_write(reg(kMode), 2, "MODE.TRIPLE");
  bench.rst_assert();
  bench.run(6);
  bench.rst_release();
  bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the reset");
  bench.check_write(reg(kMode), 1, "MODE.SPLIT while triple-core mode is in effect");
  bench.check_read(reg(kMode), "MODE after the refused SPLIT write");
  bench.check_read(reg(kStatus), "STATUS after the refused SPLIT write");
}

Register tri_forward_main("tri_forward_main", forward_main, 2000000);
Register tri_forward_checker("tri_forward_checker", forward_checker, 2000000);
Register tri_forward_third("tri_forward_third", forward_third, 2000000);
Register tri_tc1_amo_result("tri_tc1_amo_result", tc1_amo_result, 2000000);
Register tri_tc1_merge_address("tri_tc1_merge_address", tc1_merge_address, 2000000);
Register tri_tc1_merge_enable("tri_tc1_merge_enable", tc1_merge_enable, 2000000);
Register tri_tc2_delay_stages("tri_tc2_delay_stages", tc2_delay_stages, 4000000);
Register tri_tc3_third_flips("tri_tc3_third_flips", tc3_third_flips, 8000000);
Register tri_tc4_repeated_fault("tri_tc4_repeated_fault", tc4_repeated_fault, 2000000);
Register tri_no_majority("tri_no_majority", no_majority, 2000000);
Register tri_both_alarms("tri_both_alarms", both_alarms, 2000000);
Register tri_donor_copy_flip("tri_donor_copy_flip", donor_copy_flip, 2000000);
Register tri_copy_word_flip("tri_copy_word_flip", copy_word_flip, 2000000);
Register tri_vote_result_flip("tri_vote_result_flip", vote_result_flip, 400000);
Register tri_vote_lane_flip("tri_vote_lane_flip", vote_lane_flip, 400000);
Register tri_outstanding_at_alarm("tri_outstanding_at_alarm", outstanding_at_alarm, 2000000);
Register tri_reset_in_forward("tri_reset_in_forward", reset_in_forward, 12000000);
Register tri_mode_writes("tri_mode_writes", mode_writes, 400000);

}  // namespace
