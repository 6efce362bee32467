#include <algorithm>
#include <cstring>
#include <random>

#include "recovery_watch.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);

namespace {

struct Flip {
  int core = 0;
  size_t index = 0;
  int bit = 0;
  uint64_t offset = 0;  // cycles after RUN is set
  bool drawn = false;   // anywhere in the core's state
};

struct Outcome {
  bool diverged = false;
  uint64_t divergence = 0;
  uint64_t safe_state = 0;
  bool safe = false;
  std::string signal;
  std::string flop;
  bool flipped = false;
  uint64_t recovered = 0;  // first retirement after the rollback
};

// with the rollback path the model also needs the main core's events
std::unique_ptr<RecoveryWatch> attach_watch(Bench &bench) {
  if (!bench.model().recovery()) return nullptr;
  return std::unique_ptr<RecoveryWatch>(new RecoveryWatch(bench));
}

bool rollback_done(Bench &bench) {
  Recovery *model = bench.model().recovery();
  return model && !model->rollbacks().empty() && model->rollbacks().back().first_retire_cycle;
}

// feeds the first divergence to the model in the cycle the checker shows it
void feed_divergence(Bench &bench) {
  auto fed = std::make_shared<bool>(false);
  bench.monitors.push_back([&bench, fed] {
    if (!bench.diverged()) {
      *fed = false;
      return;
    }
    if (*fed) return;
    *fed = true;
    bench.model().divergence(unsigned(bench.cycle() - bench.divergence_cycle()));
  });
}

std::string &last_flop() {
  static std::string name = "nothing";
  return name;
}

// Assertions that a random flip in one core breaks by itself. A flipped flop behind one of the
// core's ports drives fields that its own port checks require to be zero, consistent or held while
// a device access waits, and the main core's delayed retire stream carries such fields on. A
// flipped copy of the split mode inputs in execute differs from its source until it reloads in the
// next cycle. A flipped valid flop sends the TCMs a request at an address of neither. Once the cores' requests differ, the checker core is answered
// with the main core's responses, so its own count of open TCM accesses is off at its flush.
std::vector<std::string> broken_by_flip(Bench &bench, int core) {
  std::vector<std::string> names = {"u_top_chk.a_flush_tcm_idle", "u_top_chk.a_itcm_address"};
  for (const char *name : {"dmem_zero_a", "dev_zero_a", "ret_zero_a", "ret_fields_a", "dev_stable_a", "split_copy_a"})
    names.push_back(bench.probes().scope[core] + ".u_cw_core_chk." + name);
  if (core == 0) names.push_back("u_recovery_chk.a_late_kind_quiet");
  return names;
}

bool apply_flip(Bench &bench, const Flip &flip, Outcome &outcome) {
  std::vector<Probe> &state = bench.probes().state[flip.core];
  if (flip.index >= state.size()) return false;
  const Probe &probe = state[flip.index];

  // A drawn flip leaves the core's input ports alone. A constant such as the main core's ctl_tap keeps
  // a flipped value for the rest of the run, which is a stuck-at fault rather than a flip of state.
  if (flip.drawn && bench.probes().is_input(flip.core, probe.name)) return false;
  std::vector<uint32_t> before, after;
  bench.probes().read_words(probe, before);
  if (flip.drawn) bench.set_flipped(broken_by_flip(bench, flip.core), "port checks of a flipped core state");
  bench.probes().flip(flip.core, flip.index, flip.bit % probe.width);
  bench.top()->eval();
  bench.probes().read_words(probe, after);
  outcome.flop = probe.name;
  outcome.flipped = before != after;
  if (outcome.flipped) last_flop() = probe.name + " bit " + std::to_string(flip.bit % probe.width);
  return outcome.flipped;
}

// the flip of the previous run, undone before the next power-on
struct PendingFlip {
  bool active = false;
  int core = 0;
  size_t index = 0;
  int bit = 0;
};

PendingFlip &pending_flip() {
  static PendingFlip pending;
  return pending;
}

// one run from power-on with the traffic program, one flip, and observation until the safe state
Outcome flip_run(Bench &bench, Flip &flip, std::mt19937_64 &random, const std::function<void()> &before_run = nullptr,
                 uint64_t irq_at = 0) {
  Outcome outcome;
  bench.track_divergence(false);

  // A net with a constant driver keeps a flipped value through por_n, so the bit is flipped
  // back here. Doing it at the end of the run would flip a live flop of the recovered pair again
  // while the caller still reads its registers.
  PendingFlip &pending = pending_flip();
  if (pending.active) {
    bench.probes().flip(pending.core, pending.index, pending.bit);
    bench.top()->eval();
    pending.active = false;
  }
  bench.power_on();
  bench.clear_divergence();
  boot_program(bench, kModeTraffic, [&] {
    bench.set_word(program(), "iterations", 1000000);
    if (before_run) before_run();
  });
  bench.track_divergence(true);
  uint64_t at = bench.run_cycle() + flip.offset;
  while (bench.cycle() < at) {
    if (irq_at && bench.cycle() >= irq_at) bench.irq_ext = 1;
    bench.tick();
  }
  if (bench.diverged()) {
    fail("%s diverged in cycle %lu before any flip, after an earlier run flipped %s",
         bench.divergence_signal().c_str(), bench.divergence_cycle(), last_flop().c_str());
    return outcome;
  }

  // a net that snaps back is not state, so another one is drawn in the same cycle
  std::vector<Probe> &state = bench.probes().state[flip.core];
  for (int attempt = 0; attempt < 200 && !apply_flip(bench, flip, outcome) && !state.empty(); attempt++) {
    flip.index = random() % state.size();
    flip.bit = int(random() % std::max(1, state[flip.index].width));
  }
  if (!outcome.flipped) return outcome;
  note("flipped %s in cycle %lu", last_flop().c_str(), bench.cycle());

  // the first divergence is kept, because the rollback restarts the comparison
  bool rollback = bench.model().recovery() != nullptr;
  uint64_t limit = bench.cycle() + 2500;
  while (bench.cycle() < limit) {
    if (irq_at && bench.cycle() >= irq_at) bench.irq_ext = 1;
    bench.tick();
    if (bench.diverged() && !outcome.diverged) {
      outcome.diverged = true;
      outcome.divergence = bench.divergence_cycle();
      outcome.signal = bench.divergence_signal();
    }
    if (rollback && rollback_done(bench) && !outcome.recovered)
      outcome.recovered = bench.model().recovery()->rollbacks().back().first_retire_cycle;
    if (outcome.diverged && bench.cycle() > outcome.divergence + 40 && (!rollback || outcome.recovered)) break;
    if (bench.safe_state_seen() && bench.cycle() > bench.safe_state_cycle() + 40) break;
  }
  bench.irq_ext = 0;
  outcome.safe = bench.safe_state_seen();
  outcome.safe_state = bench.safe_state_cycle();

  const Probe &probe = bench.probes().state[flip.core][flip.index];
  pending = {true, flip.core, flip.index, flip.bit % probe.width};
  return outcome;
}

// a rollback that completed, against the model
void check_rollback(Bench &bench, const Outcome &outcome, const char *what) {
  if (outcome.safe) {
    fail("%s: %s diverges in cycle %lu, safe_state in cycle %lu instead of a rollback", what, outcome.signal.c_str(),
         outcome.divergence, outcome.safe_state);
    return;
  }
  if (!outcome.recovered) {
    fail("%s: %s diverges in cycle %lu, no retirement after the rollback", what, outcome.signal.c_str(),
         outcome.divergence);
    return;
  }
  bench.check_read(reg(kFaultStatus), what);
  bench.check_read(reg(kFaultFirst), what);
  bench.check_read(reg(kRollbackCount), what);
  bench.check_read(reg(kLastRecovery), what);
  if (bench.read(reg(kLastRecovery)) > 400) fail("%s: recovery time above 400 cycles", what);
  if (bench.read(reg(kAlarmCount)) == 0) fail("%s: ALARM_COUNT is zero after an alarm", what);
  if (bench.top()->safe_state)
    fail("%s: safe_state after a recovered rollback, FAULT_FIRST 0x%05x", what, bench.read(reg(kFaultFirst)));
}

// reaction to an alarm against the model, fatal without the rollback path
void check_reaction(Bench &bench, const Outcome &outcome, const char *what) {
  if (bench.model().recovery()) {
    check_rollback(bench, outcome, what);
    return;
  }
  if (!outcome.safe) {
    fail("%s: %s diverges in cycle %lu, no safe_state", what, outcome.signal.c_str(), outcome.divergence);
    return;
  }
  if (bench.model().safe_state_cycle() != outcome.safe_state)
    fail("%s: safe_state in cycle %lu, the model expects %lu (divergence of %s in %lu)", what, outcome.safe_state,
         bench.model().safe_state_cycle(), outcome.signal.c_str(), outcome.divergence);
  bench.check_read(reg(kFaultStatus), what);
  bench.check_read(reg(kFaultFirst), what);
  // a mismatch after the halt is a further alarm report, so only the first is predicted
  uint32_t alarms = bench.read(reg(kAlarmCount));
  if (alarms == 0) fail("%s: ALARM_COUNT is zero after an alarm", what);
  bench.check_read(reg(kStatus), what);
  if (bench.axi_valid_rises_after(outcome.divergence + 5))
    fail("%s: %lu AXI transactions issued after the alarm", what, bench.axi_valid_rises_after(outcome.divergence + 5));
  for (uint64_t edge : bench.err_pin_edges())
    if (edge > outcome.safe_state + 1) {
      fail("%s: err_pin changed in cycle %lu, safe_state since %lu", what, edge, outcome.safe_state);
      break;
    }
  if (bench.top()->err_pin) fail("%s: err_pin high in the safe state", what);
}

// The model takes the main core's retire port as it comes, so an event that the alarm will discard can
// break its order rules. Any other broken rule fails the flip.
void check_model_rules(Bench &bench, const Outcome &outcome) {
  Recovery *model = bench.model().recovery();
  if (!model) return;
  for (const std::string &text : model->violations()) {
    uint64_t cycle = strtoull(text.c_str() + strlen("cycle "), nullptr, 10);
    if (outcome.diverged && cycle >= outcome.divergence && cycle <= outcome.divergence + 4) continue;
    fail("flip of %s: model rule broken at %s", outcome.flop.c_str(), text.c_str());
  }
}

Flip draw(Bench &bench, std::mt19937_64 &random, int core) {
  Flip flip;
  flip.core = core;
  std::vector<Probe> &state = bench.probes().state[core];
  flip.index = state.empty() ? 0 : random() % state.size();
  flip.bit = state.empty() ? 0 : int(random() % std::max(1, state[flip.index].width));
  flip.offset = 20 + random() % 1500;
  flip.drawn = true;
  return flip;
}

void campaign(Bench &bench) {
  std::mt19937_64 random(bench.options().seed * 0x9E3779B97F4A7C15ull + 11);
  feed_divergence(bench);
  auto watch = attach_watch(bench);
  const int wanted = int(plusarg_number("flips", 240));
  std::map<int64_t, int> histogram;
  int masked[2] = {0, 0}, detected[2] = {0, 0}, attempts = 0, done = 0;
  while (done < wanted && attempts < 4 * wanted && failure_count() < 20) {
    attempts++;
    int core = done % 2;
    Flip flip = draw(bench, random, core);

    Outcome outcome = flip_run(bench, flip, random);
    if (!outcome.flipped) continue;
    done++;
    check_model_rules(bench, outcome);
    if (!outcome.diverged) {
      masked[core]++;
      if (outcome.safe) fail("flip of %s: safe_state in cycle %lu without a divergent output", outcome.flop.c_str(),
                             outcome.safe_state);
      continue;
    }
    detected[core]++;
    if (watch) {
      check_reaction(bench, outcome, outcome.flop.c_str());
      int64_t recovery = outcome.recovered ? int64_t(bench.read(reg(kLastRecovery))) : -1;
      histogram[recovery / 50 * 50]++;
      continue;
    }
    int64_t latency = outcome.safe ? int64_t(outcome.safe_state) - 1 - int64_t(outcome.divergence) : -1;
    histogram[latency]++;
    if (latency != 4)
      fail("flip of %s in core %d: %s diverges in cycle %lu, alarm %ld cycles later", outcome.flop.c_str(), core,
           outcome.signal.c_str(), outcome.divergence, long(latency));
    check_reaction(bench, outcome, outcome.flop.c_str());
  }
  printf("campaign: %d flips, main %d detected %d masked, checker %d detected %d masked\n", done, detected[0],
         masked[0], detected[1], masked[1]);
  for (const auto &bin : histogram)
    printf("histogram: %s %ld: %d\n", watch ? "recovery time from" : "latency", long(bin.first), bin.second);
  if (done < wanted) fail("only %d of %d flips landed on state", done, wanted);
}

// a diverging flip, found on the fixed seed
bool find_detected(Bench &bench, std::mt19937_64 &random, int core, Flip &flip, Outcome &outcome,
                   const std::function<void()> &before_run = nullptr) {
  for (int attempt = 0; attempt < 40; attempt++) {
    flip = draw(bench, random, core);
    outcome = flip_run(bench, flip, random, before_run);
    if (outcome.flipped && outcome.diverged) return true;
  }
  fail("no diverging flip found in 40 attempts");
  return false;
}

void reaction(Bench &bench) {
  std::mt19937_64 random(bench.options().seed + 3);
  feed_divergence(bench);
  compare_safety_outputs(bench);
  auto watch = attach_watch(bench);
  const Probe *retire = bench.core_signal(0, "ret_valid");
  uint64_t last_retire = 0;
  bench.monitors.push_back([&] {
    if (bench.value(retire)) last_retire = bench.cycle();
  });
  for (int core = 0; core < 2; core++) {
    Flip flip;
    Outcome outcome;
    if (!find_detected(bench, random, core, flip, outcome, [&] { bench.write(reg(kErrpinPeriod), 5); })) return;
    check_reaction(bench, outcome, core ? "checker flip" : "main flip");
    if (watch) continue;
    const auto &edges = bench.err_pin_edges();
    uint64_t expected = bench.run_cycle() + 5;
    for (uint64_t edge : edges) {
      if (edge <= bench.run_cycle() || edge > outcome.safe_state) continue;
      if (edge != expected) {
        fail("err_pin edge in cycle %lu, expected %lu (period 5 from RUN in cycle %lu)", edge, expected,
             bench.run_cycle());
        break;
      }
      expected += 5;
    }
    if (last_retire > outcome.safe_state + 10)
      fail("main core retired in cycle %lu, safe_state since %lu", last_retire, outcome.safe_state);
    bool running = bench.read(reg(kStatus)) & 2;
    if (!running) fail("STATUS.RUN cleared by the safe state");
  }
}

// An interrupt raised as the alarm comes. The divergence is seen at t+2 when the checker
// drives its output, so the input rises in t+3 or t+4 and reaches the main core at the alarm.
void irq_with_alarm(Bench &bench) {
  std::mt19937_64 random(bench.options().seed + 5);
  feed_divergence(bench);
  auto watch = attach_watch(bench);
  const Probe *valid = bench.core_signal(0, "ret_valid");
  const Probe *kind = bench.core_signal(0, "ret_trap_kind");
  std::vector<uint64_t> interrupts;
  int delay = 0;
  bench.monitors.push_back([&] {
    if (bench.value(valid) && bench.value(kind) == 2) interrupts.push_back(bench.cycle());
    if (bench.diverged() && bench.cycle() == bench.divergence_cycle() + 2 + delay) bench.irq_ext = 1;
  });
  for (delay = 0; delay < 2; delay++) {
    Flip flip;
    Outcome outcome;
    interrupts.clear();
    if (!find_detected(bench, random, delay, flip, outcome)) return;
    uint64_t alarm = outcome.divergence + 4;
    for (uint64_t cycle : interrupts)
      if (cycle >= alarm && (!outcome.recovered || cycle < outcome.recovered))
        fail("interrupt raised in cycle %lu: trap entry retired in cycle %lu, alarm in cycle %lu",
             outcome.divergence + 3 + delay, cycle, alarm);
    check_reaction(bench, outcome, "interrupt with the alarm");
    note("interrupt input from cycle %lu, alarm in %lu, %zu interrupt entries", outcome.divergence + 3 + delay, alarm,
         interrupts.size());
  }
}

// a storage word outside the cores whose hierarchical name holds every part given
size_t find_storage(const DesignState &state, std::initializer_list<const char *> parts) {
  for (size_t i = 0; i < state.words.size(); i++) {
    bool match = true;
    for (const char *part : parts) match = match && state.words[i].name.find(part) != std::string::npos;
    if (match) return i;
  }
  std::string wanted;
  for (const char *part : parts) wanted += std::string(" ") + part;
  fail("vpi: no storage word named with%s", wanted.c_str());
  return state.words.size();
}

// The fault registers after a fatal fault that the model does not see, checked against the
// specification. From the safe state on nothing leaves decode and no trap is entered, but the
// instructions already in execute, memory and writeback still complete, so the main core reports
// at most three more events. A divide in execute can take up to about 66 cycles to get there.
// Returns the instruction bits of those events.
std::vector<uint32_t> expect_fatal(Bench &bench, int source, uint64_t earliest, uint64_t latest, const char *what) {
  const Probe *valid = bench.core_signal(0, "ret_valid");
  const Probe *insn = bench.core_signal(0, "ret_insn");
  std::vector<std::pair<uint64_t, uint32_t>> events;
  bench.monitors.push_back([&bench, valid, insn, &events] {
    if (bench.value(valid)) events.push_back({bench.cycle(), uint32_t(bench.value(insn))});
  });
  bench.run(200);
  bench.monitors.pop_back();
  std::vector<uint32_t> drained;
  if (!bench.safe_state_seen()) {
    fail("%s: no safe_state", what);
    return drained;
  }
  if (bench.safe_state_cycle() < earliest || bench.safe_state_cycle() > latest)
    fail("%s: safe_state in cycle %lu, expected in cycles %lu to %lu", what, bench.safe_state_cycle(), earliest, latest);
  uint32_t status = bench.read(reg(kFaultStatus));
  uint32_t first = bench.read(reg(kFaultFirst));
  if (!(status & (1u << source))) fail("%s: FAULT_STATUS 0x%05x without bit %d", what, status, source);
  if (first != (1u << source)) fail("%s: FAULT_FIRST 0x%05x, expected 0x%05x", what, first, 1u << source);
  if (!(bench.read(reg(kStatus)) & (1u << 5))) fail("%s: STATUS.SAFE_STATE clear", what);

  uint64_t last = 0;
  for (const auto &event : events)
    if (event.first > bench.safe_state_cycle()) {
      drained.push_back(event.second);
      last = event.first;
    }
  if (drained.size() > 3)
    fail("%s: main core reported %zu events after safe_state in cycle %lu, the last in cycle %lu", what,
         drained.size(), bench.safe_state_cycle(), last);
  if (bench.axi_valid_rises_after(bench.safe_state_cycle() + 10))
    fail("%s: AXI request after the safe state", what);
  return drained;
}

// Comparator A's registered rail is set for one cycle, the given number of cycles after RUN, while
// B's stays clear. The invalid pair is registered in t+5 and sets CMP_PAIR and safe_state in t+6,
// with the rail at t+4. Returns the instruction bits of the events after the safe state.
std::vector<uint32_t> comparator_pair_after(Bench &bench, DesignState &state, size_t rail, uint64_t delay) {
  if (!boot_program(bench, kModeTraffic, [&] {
        bench.set_word(program(), "iterations", 1000000);
        bench.check_write(reg(kSelftestPeriod), 0, "SELFTEST_PERIOD");
      }))
    return {};
  bench.run(delay);
  if (bench.safe_state_seen() || (bench.read(reg(kFaultStatus)) & kFaultMask)) {
    fail("fault before the rail flip, FAULT_STATUS 0x%05x", bench.read(reg(kFaultStatus)));
    return {};
  }
  std::vector<uint32_t> before = state.read(rail);
  bench.set_flipped({"u_lockstep_chk.a_rail_a_has_cause", "u_lockstep_chk.a_pair_valid",
                     "u_lockstep_chk.a_alarm_has_cause"},
                    "the set rail is the one they watch, with no difference behind it");
  state.flip(rail, 0);
  bench.top()->eval();
  if (state.read(rail) == before) {
    fail("vpi: %s does not keep a flip", state.words[rail].name.c_str());
    return {};
  }
  uint64_t rail_cycle = bench.cycle();
  note("%s set in cycle %lu", state.words[rail].name.c_str(), rail_cycle);
  std::vector<uint32_t> drained =
      expect_fatal(bench, cw_tlm::kFaultCmpPair, rail_cycle + 2, rail_cycle + 2, "invalid dual-rail pair");
  if (!(bench.read(reg(kFaultStatus)) & (1u << cw_tlm::kFaultAlarm))) fail("no ALARM with the true rail set");
  return drained;
}

void comparator_pair(Bench &bench) {
  bench.power_on();
  DesignState state;
  state.collect();
  size_t rail = find_storage(state, {".u_cmp.", "g_side[0]", "cmp_rail_q"});
  if (rail == state.words.size()) return;
  comparator_pair_after(bench, state, rail, 3000);
}

// div, divu, rem and remu, and their word forms
bool is_divide(uint32_t insn) {
  uint32_t opcode = insn & 0x7F, funct3 = (insn >> 12) & 7, funct7 = insn >> 25;
  return (opcode == 0x33 || opcode == 0x3B) && funct7 == 1 && funct3 >= 4;
}

// The same fault on the program built with its code shifted, swept across an iteration of the
// traffic loop. The sweep must meet the loop's divide in execute at least once, and that divide
// then retires long after the safe state.
void comparator_pair_shifted(Bench &bench) {
  if (!program().symbols.count("layout_pad")) {
    fail("program %s is not the shifted build (no layout_pad)", program_path().c_str());
    return;
  }
  bench.power_on();
  DesignState state;
  state.collect();
  size_t rail = find_storage(state, {".u_cmp.", "g_side[0]", "cmp_rail_q"});
  if (rail == state.words.size()) return;
  int met = 0, runs = 0;
  for (uint64_t delay = 3000; delay < 3128; delay += 8) {
    if (runs) bench.power_on();
    std::vector<uint32_t> drained = comparator_pair_after(bench, state, rail, delay);
    runs++;
    if (std::any_of(drained.begin(), drained.end(), is_divide)) met++;
  }
  note("%d of %d faults met a divide in flight", met, runs);
  if (!met) fail("no fault of the sweep met a divide in flight, so the drain after the safe state went untested");
}

// The mismatch flop of comparator B's retire lane is held clear from power-on, so that lane
// cannot fire in its step of the boot round.
void selftest_dead_lane(Bench &bench) {
  DesignState state;
  state.collect();
  size_t lane = find_storage(state, {".u_cmp.", "g_side[1]", "u_lane_retire", "lane_mismatch_q"});
  if (lane == state.words.size()) return;
  std::vector<uint32_t> clear(state.read(lane).size(), 0);
  bench.monitors.push_back([&] {
    state.write(lane, clear);
    bench.top()->eval();
  });
  bench.power_on();
  bench.run(120);
  uint32_t status = bench.read(reg(kSelftestStatus));
  uint32_t expected = (1u << 1) | (3u << 4) | (1u << 7);
  if ((status & 0xF2u) != expected)
    fail("SELFTEST_STATUS 0x%08x, expected FAIL with FAIL_LANE 3 and FAIL_SIDE 1 (0x%02x in bits 7:0 without 0)", status,
         expected);
  if (!bench.safe_state_seen()) {
    fail("no safe_state after a dead self-test lane");
    bench.monitors.clear();
    return;
  }
  // the boot round starts in cycle 2 with four cycles a step, and B3 is its eleventh step
  uint64_t step_end = bench.functional_release_cycle() + 2 + 4 * 11;
  note("safe_state in cycle %lu, %lu cycles after the functional reset", bench.safe_state_cycle(),
       bench.safe_state_cycle() - bench.functional_release_cycle());
  expect_fatal(bench, cw_tlm::kFaultSelftest, step_end, step_end + 4, "dead self-test lane");
  bench.monitors.clear();
}

// Alarms swept across one device access, from before its presentation to after its AXI request, so that
// the alarm meets the presentation, the tap and validation of its forced checkpoint, the commit
// decision and the request in turn. A flip of x31, which the traffic loop does not use, reaches the state
// signature in the next cycle.
// AXI ready in a fixed pattern of the cycles since RUN, high in 4 of every 11, and a fixed latency,
// so that every run draws the same backpressure up to its flip
bool pattern_ready(uint64_t since_run) { return (since_run * 7) % 11 < 4; }

void around_access(Bench &bench, bool backpressure) {
  std::mt19937_64 random(bench.options().seed + 7);
  feed_divergence(bench);
  auto watch = attach_watch(bench);
  if (!watch) return;
  if (backpressure) {
    bench.options().lat_min = bench.options().lat_max = 6;
    bench.monitors.push_back(
        [&bench] { bench.options().ready_pct = pattern_ready(bench.cycle() - bench.run_cycle()) ? 100 : 0; });
  }
  const Probe *valid = bench.core_signal(0, "dev_req_valid");
  const std::vector<Probe> &state = bench.probes().state[0];
  size_t target = state.size();
  for (size_t i = 0; i < state.size(); i++)
    if (state[i].name.find("rf_gpr[31]") != std::string::npos) target = i;
  if (!valid || target == state.size()) {
    fail("vpi: dev_req_valid or x31 of the main core not found");
    return;
  }
  std::vector<uint64_t> presentations, requests, responses;
  bool last_valid = false, last_request = false;
  bench.monitors.push_back([&] {
    bool now = bench.value(valid) != 0;
    if (now && !last_valid) presentations.push_back(bench.cycle());
    last_valid = now;
    bool request = bench.top()->axi_arvalid || bench.top()->axi_awvalid;
    if (request && !last_request) requests.push_back(bench.cycle());
    last_request = request;
    Vcw_dcls_top *top = bench.top();
    if ((top->axi_rvalid && top->axi_rready) || (top->axi_bvalid && top->axi_bready))
      responses.push_back(bench.cycle());
  });

  // the fault-free run places the access
  bench.axi().clear_log();
  bench.power_on();
  boot_program(bench, kModeTraffic, [&] { bench.set_word(program(), "iterations", 1000000); });
  presentations.clear();
  requests.clear();
  responses.clear();
  watch->taps.clear();
  bench.run(3000);
  uint64_t run = bench.run_cycle(), request = 0, presented = 0, tap = 0;
  for (uint64_t cycle : requests)
    if (!request && cycle > run + 1200) request = cycle;
  for (uint64_t cycle : presentations)
    if (cycle < request) presented = cycle;
  for (uint64_t cycle : watch->taps)
    if (cycle >= presented && cycle < request) tap = cycle;
  if (!request || !presented || !tap) {
    fail("fault-free run: no AXI request with a presentation and a tap before it (request %lu, presented %lu, tap %lu)",
         request, presented, tap);
    return;
  }
  uint64_t response = 0;
  for (uint64_t cycle : responses)
    if (!response && cycle > request) response = cycle;
  if (backpressure && !response) {
    fail("fault-free run: no AXI response after the request in cycle %lu", request);
    return;
  }
  note("fault-free run: access presented %lu cycles after RUN, tap %lu, validation %lu, AXI request %lu, response %lu",
       presented - run, tap - run, tap + 4 - run, request - run, response ? response - run : 0);

  // every run issues the fault-free run's transactions, each once and in order
  std::vector<AxiAccess> reference = bench.axi().log();
  size_t index = 0;
  while (index < reference.size() && reference[index].cycle < request) index++;

  // the flip in cycle f shows in the signature in f+1, so the alarm comes in f+5
  int dropped = 0, committed = 0;
  uint64_t last = backpressure ? response + 2 : request + 2;
  for (uint64_t alarm = presented - 2; alarm <= last; alarm++) {
    Flip flip;
    flip.core = 0;
    flip.index = target;
    flip.bit = int(alarm % 64);
    flip.offset = alarm - 5 - run;
    presentations.clear();
    requests.clear();
    bench.axi().clear_log();
    Outcome outcome = flip_run(bench, flip, random);
    char what[96];
    snprintf(what, sizeof what, "alarm %ld cycles from the presentation", long(alarm) - long(presented));
    if (!outcome.flipped || !outcome.diverged) {
      fail("%s: the flip of x31 did not diverge", what);
      continue;
    }
    uint64_t shift = bench.run_cycle() - run;
    if (outcome.divergence + 4 != alarm + shift)
      note("%s: divergence in cycle %lu of the run, alarm expected in %lu", what, outcome.divergence - bench.run_cycle(),
           alarm - run);
    check_rollback(bench, outcome, what);
    if (Recovery *model = bench.model().recovery())
      for (size_t i = 0; i < model->violations().size(); i++)
        fail("%s: model rule broken at %s", what, model->violations()[i].c_str());

    // every run is the fault-free one up to its flip
    if (alarm > presented && std::find(presentations.begin(), presentations.end(), presented + shift) ==
                                 presentations.end())
      fail("%s: the access was not presented in cycle %lu of the run as in the fault-free run", what,
           presented - run);
    if (alarm + 2 > request)
      committed++;
    else
      dropped++;

    if (backpressure) {
      bench.run(400);
      const std::vector<AxiAccess> &log = bench.axi().log();
      if (log.size() < index + 3) fail("%s: %zu AXI transactions, the run did not get past the access", what, log.size());
      for (size_t i = 0; i < log.size() && i < reference.size(); i++)
        if (log[i].write != reference[i].write || log[i].addr != reference[i].addr || log[i].size != reference[i].size) {
          fail("%s: AXI transaction %zu is %c 0x%08x in cycle %lu, the fault-free run had %c 0x%08x", what, i,
               log[i].write ? 'W' : 'R', log[i].addr, log[i].cycle, reference[i].write ? 'W' : 'R', reference[i].addr);
          break;
        }
    }
  }
  note("%d alarms before the commit of the access, %d after it", dropped, committed);
}

void around_access_plain(Bench &bench) { around_access(bench, false); }

// Alarms in every cycle from the presentation to the response, with the AXI ready low in most
// cycles: an access dropped before its commit is issued once after the resume, and one committed
// is answered from the record, so every run issues the fault-free run's transactions.
void around_access_backpressure(Bench &bench) { around_access(bench, true); }


Register alarm_campaign("alarm_campaign", campaign, 8000000);
Register alarm_reaction("alarm_reaction", reaction, 1000000);
Register alarm_irq_same_cycle("alarm_irq_same_cycle", irq_with_alarm, 1000000);
Register alarm_comparator_pair("alarm_comparator_pair", comparator_pair, 400000);
Register alarm_comparator_pair_shifted("alarm_comparator_pair_shifted", comparator_pair_shifted, 1000000);
Register alarm_selftest_lane("alarm_selftest_lane", selftest_dead_lane, 400000);
Register alarm_around_access("alarm_around_access", around_access_plain, 1000000);
Register alarm_around_access_backpressure("alarm_around_access_backpressure", around_access_backpressure, 6000000);

}  // namespace
