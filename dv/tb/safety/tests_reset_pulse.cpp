#include "rollback_run.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index);

namespace {

constexpr uint32_t kStatusRunBit = 1u << 1;
constexpr uint32_t kStatusSplitBit = 1u << 2;
constexpr uint32_t kStatusRollbackBit = 1u << 3;
constexpr uint32_t kStatusSafeBit = 1u << 5;
constexpr uint32_t kStatusTripleBit = 1u << 8;
constexpr uint32_t kStatusForwardBit = 1u << 9;
constexpr uint32_t kIterations = 300;

enum Mode { kLockstep, kSplit, kTriple };

const char *mode_name(Mode mode) { return mode == kSplit ? "split" : mode == kTriple ? "triple" : "lockstep"; }

uint32_t bit(int source) { return 1u << source; }

// The safety program keeps its stack at the top of the DTCM, in core 1's half, so in split mode
// each core runs a loop of its own in its own halves. Core 0 stores 200 counts to its DTCM and to AXI
// memory, reads each back from AXI and ends the test. Core 1 counts in its DTCM until the reset.
constexpr uint32_t kSplitBoot0 = 0x80004000u;
constexpr uint32_t kSplitCounter0 = 0x80017000u;
constexpr uint32_t kSplitCount0 = 200;
const uint32_t kSplitLoop0[] = {
    0x00013297u,  // auipc t0, 0x13
    0x400003b7u,  // lui t2, 0x40000
    0x60000eb7u,  // lui t4, 0x60000
    0x00000313u,  // li t1, 0
    0x0c800e13u,  // li t3, 200
    0x00130313u,  // addi t1, t1, 1
    0x0062b023u,  // sd t1, 0(t0)
    0x006eb023u,  // sd t1, 0(t4)
    0x000ebf03u,  // ld t5, 0(t4)
    0xffc318e3u,  // bne t1, t3, -16
    0x0003a023u,  // sw zero, 0(t2)
    0x0000006fu,  // j 0
};
constexpr uint32_t kSplitBoot1 = 0x80008000u;
constexpr uint32_t kSplitCounter1 = 0x80018000u;
const uint32_t kSplitLoop1[] = {
    0x00010297u,  // auipc t0, 0x10
    0x00130313u,  // addi t1, t1, 1
    0x0062b023u,  // sd t1, 0(t0)
    0xff9ff06fu,  // j -8
};

std::string vpi_text(vpiHandle handle, int property) {
  const char *value = vpi_get_str(property, handle);
  return value ? value : "";
}

// full names come without the root scope that the lookup needs
vpiHandle functional_reset_net() {
  static vpiHandle handle = nullptr;
  static bool searched = false;
  if (searched) return handle;
  searched = true;
  vpiHandle roots = vpi_iterate(vpiModule, nullptr);
  while (vpiHandle root = roots ? vpi_scan(roots) : nullptr) {
    if (vpi_text(root, vpiDefName) != "cw_dcls_top") continue;
    for (std::string prefix : {"", "TOP."}) {
      std::string name = prefix + vpi_text(root, vpiFullName) + ".func_rst_n";
      if (!handle) handle = vpi_handle_by_name(const_cast<char *>(name.c_str()), nullptr);
    }
  }
  if (!handle) fail("vpi: func_rst_n of cw_dcls_top not found");
  return handle;
}

// Pulses of rst_n, each seen low at exactly two rising edges, driven from a monitor so that they land
// on their cycles also in the middle of an apb burst. A pulse is named by the cycle whose rising edge
// is its edge 1, and the next one can fall as early as its release.
struct Pulse {
  bool rst_n[4] = {};        // at the edges of cycles fall - 1 to fall + 2
  bool design_reset[3] = {}; // func_rst_n low in cycles fall + 3 to fall + 5
  bool bench_reset[3] = {};
};

struct Pulses {
  std::map<uint64_t, Pulse> at;
};

void drive_pulses(Bench &bench, std::shared_ptr<Pulses> pulses) {
  vpiHandle net = functional_reset_net();
  bench.monitors.push_back([&bench, pulses, net] {
    uint64_t cycle = bench.cycle();
    if (pulses->at.count(cycle)) bench.rst_assert();
    if (pulses->at.count(cycle - 2) && !pulses->at.count(cycle)) bench.rst_release();
    bool design_low = false;
    if (net) {
      s_vpi_value value;
      value.format = vpiIntVal;
      vpi_get_value(net, &value);
      design_low = !value.value.integer;
    }
    for (auto &item : pulses->at) {
      uint64_t fall = item.first;
      if (cycle + 1 >= fall && cycle <= fall + 2) item.second.rst_n[cycle + 1 - fall] = bench.top()->rst_n;
      if (cycle >= fall + 3 && cycle <= fall + 5) {
        item.second.design_reset[cycle - fall - 3] = design_low;
        item.second.bench_reset[cycle - fall - 3] = bench.functional_in_reset();
      }
    }
  });
}

void schedule(Bench &bench, std::shared_ptr<Pulses> pulses, uint64_t fall, const char *what) {
  if (fall <= bench.cycle()) fail("%s: edge 1 in cycle %lu, already passed", what, fall);
  pulses->at[fall] = Pulse();
  note("%s: rst_n low at the edges of cycles %lu and %lu, functional reset expected in cycle %lu", what, fall,
       fall + 1, fall + 4);
}

// the pulse seen low at exactly two edges, and the functional reset in exactly one cycle
void check_pulse(Bench &bench, std::shared_ptr<Pulses> pulses, uint64_t fall, const char *what) {
  if (bench.cycle() <= fall + 5) bench.run(fall + 6 - bench.cycle());
  const Pulse &pulse = pulses->at[fall];
  if (!pulse.rst_n[0] || pulse.rst_n[1] || pulse.rst_n[2] || !pulse.rst_n[3])
    fail("%s: rst_n at the edges of cycles %lu to %lu was %d%d%d%d, expected 1001", what, fall - 1, fall + 2,
         pulse.rst_n[0], pulse.rst_n[1], pulse.rst_n[2], pulse.rst_n[3]);
  if (pulse.bench_reset[0] || !pulse.bench_reset[1] || pulse.bench_reset[2])
    fail("%s: the testbench placed the functional reset in cycles %lu to %lu as %d%d%d, expected 010", what, fall + 3,
         fall + 5, pulse.bench_reset[0], pulse.bench_reset[1], pulse.bench_reset[2]);
  if (pulse.design_reset[0] || !pulse.design_reset[1] || pulse.design_reset[2])
    fail("%s: func_rst_n low in cycles %lu to %lu as %d%d%d, expected 010", what, fall + 3, fall + 5,
         pulse.design_reset[0], pulse.design_reset[1], pulse.design_reset[2]);
}

// STATUS and CTRL read in the first cycle after the functional reset, against the model unless it
// was not told of a fault
Bench::Result first_access(Bench &bench, uint64_t fall, const char *what, bool predicted = true) {
  auto first = bench.burst({{false, reg(kStatus), 0, 0xF}, {false, reg(kCtrl), 0, 0xF}}, fall + 5);
  if (bench.functional_release_cycle() != fall + 5)
    fail("%s: functional release in cycle %lu, expected %lu", what, bench.functional_release_cycle(), fall + 5);
  for (int i = 0; i < 2; i++) {
    const Bench::Result &result = first[i];
    if (result.error || (predicted && result.data != result.expected_data))
      fail("%s: %s read set up in cycle %lu gave 0x%08x%s, the model expects 0x%08x%s", what, i ? "CTRL" : "STATUS",
           result.setup, result.data, result.error ? " PSLVERR" : "", result.expected_data,
           result.expected_error ? " PSLVERR" : "");
  }
  if (first[0].data & kStatusRunBit) fail("%s: STATUS.RUN set after the reset", what);
  return first[0];
}

Bench::Result apply_pulse(Bench &bench, std::shared_ptr<Pulses> pulses, uint64_t fall, const char *what) {
  schedule(bench, pulses, fall, what);
  Bench::Result status = first_access(bench, fall, what);
  check_pulse(bench, pulses, fall, what);
  return status;
}

void check_registers(Bench &bench, const char *what) {
  for (const RegisterInfo &info : register_table()) {
    char label[96];
    snprintf(label, sizeof label, "%s %s", what, info.name);
    bench.check_read(reg(info.offset), label);
  }
}

void check_mode(Bench &bench, Mode mode, const char *what) {
  uint32_t status = bench.read(reg(kStatus));
  bool triple = status & kStatusTripleBit, split = status & kStatusSplitBit;
  if (triple != (mode == kTriple) || split != (mode == kSplit))
    fail("%s: STATUS 0x%08x, expected %s mode", what, status, mode_name(mode));
}

// MODE is written after power-on, and a long functional reset puts triple-core mode in effect. The
// safety outputs follow the model only in runs whose faults it is told of.
bool power_up(Bench &bench, Mode mode, bool compare = true) {
  bench.monitors.clear();
  bench.axi().clear_end();
  bench.axi().clear_log();
  bench.track_divergence(false);
  bench.power_on();
  bench.clear_divergence();
  if (compare) compare_safety_outputs(bench);
  if (mode == kTriple && !bench.probes().has_third()) {
    fail("the design has no third core, so triple-core mode cannot run");
    return false;
  }
  if (mode == kSplit) {
    bench.check_write(reg(kMode), 1, "MODE.SPLIT");
    bench.check_write(reg(kBootAddr), kSplitBoot0, "BOOT_ADDR");
    bench.check_write(reg(kBootAddr1), kSplitBoot1, "BOOT_ADDR1");
  }
  if (mode == kTriple) {
    bench.check_write(reg(kMode), 2, "MODE.TRIPLE");
    bench.rst_assert();
    bench.run(6);
    bench.rst_release();
    bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the functional reset");
  }
  return true;
}

bool load_program(Bench &bench, Mode mode, ProgramMode program_mode, uint32_t iterations) {
  if (!bench.wait_init() || !bench.load(program())) return false;
  if (mode == kSplit) {
    bool ok = true;
    for (uint32_t i = 0; i < sizeof kSplitLoop0 / 4; i++)
      ok = ok && bench.write(kApbItcm + (kSplitBoot0 - kItcmBase) + 4 * i, kSplitLoop0[i]);
    for (uint32_t i = 0; i < sizeof kSplitLoop1 / 4; i++)
      ok = ok && bench.write(kApbItcm + (kSplitBoot1 - kItcmBase) + 4 * i, kSplitLoop1[i]);
    for (uint32_t counter : {kSplitCounter0, kSplitCounter1})
      ok = ok && bench.write(kApbDtcm + (counter - kDtcmBase), 0) && bench.write(kApbDtcm + (counter - kDtcmBase) + 4, 0);
    if (!ok) {
      fail("boot: window write of the split-mode loops answered PSLVERR");
      return false;
    }
  }
  return bench.set_word(program(), "mode", program_mode) && bench.set_word(program(), "iterations", iterations);
}

// final DTCM of the recovery program, computed from its source
void expect_program_results(Bench &bench, uint32_t iterations, const char *what) {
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
    if (word("counter", i) != counter[i]) {
      fail("%s: counter[%d] is 0x%lx, expected 0x%lx", what, i, word("counter", i), counter[i]);
      return;
    }
  for (int i = 0; i < 64; i++)
    if (word("keep", i) != keep[i]) {
      fail("%s: keep[%d] is 0x%lx, expected 0x%lx", what, i, word("keep", i), keep[i]);
      return;
    }
  if (word("result", 0) != 1) fail("%s: time reads went backwards", what);
  if (word("result", 1) != iterations || word("result", 2) != stored)
    fail("%s: result is %lu and 0x%lx, expected %u and 0x%lx", what, word("result", 1), word("result", 2), iterations,
         stored);
}

// DTCM counters of both split-mode loops, and core 0's AXI accesses
void expect_split_results(Bench &bench, const char *what) {
  auto word = [&](uint32_t address) {
    bool error = false;
    uint64_t low = bench.read(kApbDtcm + (address - kDtcmBase), &error);
    uint64_t high = bench.read(kApbDtcm + (address - kDtcmBase) + 4, &error);
    if (error) fail("%s: window read of 0x%08x answered PSLVERR", what, address);
    return low | high << 32;
  };
  if (word(kSplitCounter0) != kSplitCount0)
    fail("%s: core 0 counted to %lu, expected %u", what, word(kSplitCounter0), kSplitCount0);
  if (word(kSplitCounter1) < 100) fail("%s: core 1 counted to %lu only", what, word(kSplitCounter1));
  uint64_t writes = 0, reads = 0, next = 1;
  for (const AxiAccess &access : bench.axi().log()) {
    if (access.addr != kRamBase) continue;
    if (access.write && access.data == next) writes++;
    if (!access.write && access.data == next) reads++, next++;
  }
  if (writes != kSplitCount0 || reads != kSplitCount0)
    fail("%s: %lu AXI writes and %lu reads of the counts in order, expected %u each", what, writes, reads,
         kSplitCount0);
}

// retirements of each core, to show that the checker and the third core run the program too
struct RetireCount {
  const Probe *valid[3] = {};
  uint64_t count[3] = {};
};

std::shared_ptr<RetireCount> count_retirements(Bench &bench, Mode mode) {
  auto counts = std::make_shared<RetireCount>();
  int cores = mode == kTriple ? 3 : 2;
  for (int core = 0; core < cores; core++) counts->valid[core] = bench.core_signal(core, "ret_valid");
  bench.monitors.push_back([&bench, counts, cores] {
    if (bench.functional_in_reset()) return;
    for (int core = 0; core < cores; core++)
      if (bench.value(counts->valid[core])) counts->count[core]++;
  });
  return counts;
}

// The recovery program to its end with no fault, in the mode that the pulses left in effect
void run_to_end(Bench &bench, Mode mode, const char *what) {
  auto counts = count_retirements(bench, mode);
  bench.axi().clear_end();
  bench.axi().clear_log();
  if (!load_program(bench, mode, kModeRecover, kIterations)) return;
  bench.clear_divergence();
  bench.track_divergence(mode != kSplit);
  if (!bench.start()) return;
  bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 600000, "the end of the program");
  if (bench.safe_state_seen())
    fail("%s: safe_state in cycle %lu, FAULT_FIRST 0x%06x", what, bench.safe_state_cycle(),
         bench.read(reg(kFaultFirst)));
  if (bench.axi().end_code()) fail("%s: program ended with code 0x%lx", what, bench.axi().end_code());
  if (bench.diverged())
    fail("%s: %s of the checker differs from the main core in cycle %lu", what, bench.divergence_signal().c_str(),
         bench.divergence_cycle());
  bench.track_divergence(false);
  bench.run(20);
  check_mode(bench, mode, what);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (status) fail("%s: FAULT_STATUS 0x%06x after the program, expected 0", what, status);
  for (uint32_t offset : {kFaultStatus, kFaultFirst, kAlarmCount, kRollbackCount, kForwardStatus, kForwardCountMain,
                          kForwardCountCheck, kForwardCountThird})
    bench.check_read(reg(offset), what);
  if (mode == kSplit) {
    expect_split_results(bench, what);
  } else {
    int failures = failure_count();
    expect_program_results(bench, kIterations, what);
    if (failure_count() != failures)
      note("%s: %u traps, the last with cause %u and mtval 0x%08x", what, read_dtcm(bench, "trap_count", 0),
           read_dtcm(bench, "trap_cause", 0), read_dtcm(bench, "trap_value", 0));
  }
  // the checker runs two cycles and the third core four cycles behind the main core
  bool behind = counts->count[1] + 2 < counts->count[0] || counts->count[1] > counts->count[0];
  if (mode == kTriple) behind = behind || counts->count[2] + 4 < counts->count[0] || counts->count[2] > counts->count[0];
  if (mode != kSplit && behind)
    fail("%s: %lu, %lu and %lu retirements of the main core, checker and third core", what, counts->count[0],
         counts->count[1], counts->count[2]);
  note("%s: program ended in cycle %lu, %lu retirements on the main core", what, bench.cycle(), counts->count[0]);
}

// Pulses whose edge 1 falls at points of the boot self-test that the previous pulse started, the
// first of them with rst_n falling again in the release cycle of the one before
void selftest_pulses(Bench &bench, Mode mode) {
  if (!power_up(bench, mode)) return;
  if (!bench.wait_init()) return;
  auto pulses = std::make_shared<Pulses>();
  drive_pulses(bench, pulses);
  uint32_t round = mode == kTriple ? 170 : 58;
  const uint32_t offsets[] = {0, 1, 3, 4, 20, round / 2, round - 4, round - 1, round};

  std::vector<uint64_t> falls = {bench.cycle() + 4};
  std::vector<std::string> labels = {"pulse after the boot round"};
  for (uint32_t offset : offsets) {
    falls.push_back(falls.back() + 5 + offset);
    labels.push_back("pulse with edge 1 in self-test cycle " + std::to_string(offset));
  }
  for (size_t i = 0; i < falls.size(); i++) schedule(bench, pulses, falls[i], labels[i].c_str());
  for (size_t i = 0; i < falls.size(); i++) {
    Bench::Result status = first_access(bench, falls[i], labels[i].c_str());
    if (((status.data & kStatusTripleBit) != 0) != (mode == kTriple))
      fail("%s: STATUS 0x%08x", labels[i].c_str(), status.data);
    check_pulse(bench, pulses, falls[i], labels[i].c_str());
  }
  bench.run(round + 20);
  check_registers(bench, "after the last pulse");
  run_to_end(bench, mode, "program after the pulses");
}

void tri_selftest(Bench &bench) { selftest_pulses(bench, kTriple); }
void lockstep_selftest(Bench &bench) { selftest_pulses(bench, kLockstep); }
void split_selftest(Bench &bench) { selftest_pulses(bench, kSplit); }

constexpr uint32_t kSelftestBootDone = 1u << 0;
constexpr uint32_t kSelftestBusy = 1u << 2;
constexpr uint32_t kSelftestPeriodic = 1u << 3;
constexpr uint32_t kSelftestFailFields = 0xF0F2;  // FAIL, FAIL_LANE, FAIL_SIDE, FAIL_SET and NEXT_SET
constexpr uint32_t kRoundSteps = 14;

// step of the round named by NEXT_LANE and NEXT_SIDE, lanes 0 to 6 of comparator A and then of B
uint32_t next_step(uint32_t status) { return (status >> 11 & 1) * 7 + (status >> 8 & 7); }

// MODE.SPLIT is set before the functional reset, so the periodic self-test runs in boot hold and
// must stop in cycle r, the first with CTRL.RUN set. After a pause, a write of SELFTEST_PERIOD at 4
// issues a step in the cycle after it, which fixes the phase of the steps. RUN follows 300 to 307
// cycles later, so r meets each cycle of a step twice.
void split_periodic(Bench &bench) {
  for (uint32_t delay = 300; delay < 308; delay++) {
    char label[96];
    snprintf(label, sizeof label, "RUN set up %u cycles after the phase write", delay);
    if (!power_up(bench, kSplit)) return;
    bench.check_write(reg(kSelftestPeriod), 4, "SELFTEST_PERIOD");
    if (!load_program(bench, kSplit, kModeIdle, 1)) return;
    auto pulses = std::make_shared<Pulses>();
    drive_pulses(bench, pulses);
    apply_pulse(bench, pulses, bench.cycle() + 1, label);
    uint64_t zero = bench.functional_release_cycle();

    // periodic rounds in boot hold
    uint32_t early = bench.access(false, reg(kSelftestStatus), 0, 0xF, zero + 100).data;
    uint32_t late = bench.access(false, reg(kSelftestStatus), 0, 0xF, zero + 400).data;
    if (!(early & kSelftestPeriodic) || !(late & kSelftestPeriodic) || (late >> 16) < (early >> 16) + 5)
      fail("%s: SELFTEST_STATUS 0x%08x and 0x%08x in boot hold, 300 cycles apart, expected PERIODIC and five "
           "more rounds",
           label, early, late);

    // pause the steps, then restart them from a known cycle
    bench.check_write(reg(kSelftestPeriod), 0x10000, label);
    bench.run(40);
    uint32_t base = bench.read(reg(kSelftestStatus));
    if ((base & (kSelftestBootDone | kSelftestBusy | kSelftestPeriodic)) != (kSelftestBootDone | kSelftestPeriodic) ||
        (base & kSelftestFailFields))
      fail("%s: SELFTEST_STATUS 0x%08x with the steps paused", label, base);
    Bench::Result phase = bench.access(true, reg(kSelftestPeriod), 4);
    if (phase.error) fail("%s: SELFTEST_PERIOD write answered PSLVERR", label);
    uint64_t first = phase.setup + 1;
    uint64_t run = phase.setup + delay;
    uint64_t r = run + 1;

    // the RUN write between status reads two cycles apart, then two reads long after
    std::vector<Bench::Request> requests = {{false, reg(kSelftestStatus), 0, 0xF}, {true, reg(kCtrl), 1, 0xF}};
    for (int i = 0; i < 4; i++) requests.push_back({false, reg(kSelftestStatus), 0, 0xF});
    std::vector<Bench::Result> results = bench.burst(requests, run - 2);
    if (results[1].error || results[1].setup != run)
      fail("%s: CTRL write set up in cycle %lu%s, expected %lu", label, results[1].setup,
           results[1].error ? " answered PSLVERR" : "", run);
    results.erase(results.begin() + 1);
    results.push_back(bench.access(false, reg(kSelftestStatus), 0, 0xF, r + 41));
    results.push_back(bench.access(false, reg(kSelftestStatus), 0, 0xF, r + 401));
    const int64_t shown[] = {-4, 0, 2, 4, 6, 40, 400};

    // Steps issued before r run to their end, so the next step may lag the last one issued until then.
    uint32_t steps = (delay + 3) / 4;
    uint64_t last = first + 4 * (steps - 1);
    uint32_t final_position = next_step(base) + steps;
    uint32_t final_pass = (base >> 16) + final_position / kRoundSteps;
    std::string seen;
    for (size_t i = 0; i < results.size(); i++) {
      const Bench::Result &result = results[i];
      uint64_t cycle = r + shown[i];
      char text[64];
      snprintf(text, sizeof text, "%sr%+ld 0x%08x", seen.empty() ? "" : ", ", shown[i], result.data);
      seen += text;
      if (result.error || result.setup != cycle + 1) {
        fail("%s: SELFTEST_STATUS read set up in cycle %lu%s, expected %lu", label, result.setup,
             result.error ? " answered PSLVERR" : "", cycle + 1);
        continue;
      }
      uint32_t issued = std::min<uint64_t>((cycle - first) / 4 + 1, steps);
      uint32_t step = next_step(result.data);
      bool settled = cycle > last + 3;
      uint32_t expected = (next_step(base) + issued) % kRoundSteps;
      bool step_ok = step == expected || (!settled && (step + 1) % kRoundSteps == expected);
      bool periodic = result.data & kSelftestPeriodic, busy = result.data & kSelftestBusy;
      if (cycle < r ? !periodic : periodic || (busy && settled))
        fail("%s: SELFTEST_STATUS of cycle r%+ld is 0x%08x, expected PERIODIC %d%s (r = %lu, last step issued in "
             "r%+ld)",
             label, shown[i], result.data, cycle < r, cycle >= r && settled ? " and BUSY 0" : "", r,
             int64_t(last - r));
      if (!step_ok || (result.data & kSelftestFailFields) || ((result.data >> 8 & 7) == 7))
        fail("%s: SELFTEST_STATUS of cycle r%+ld is 0x%08x, expected step %u of the round%s (r = %lu, last step "
             "issued in r%+ld)",
             label, shown[i], result.data, expected, settled ? "" : " or the one before", r, int64_t(last - r));
      if (shown[i] >= 40 && (result.data >> 16) != final_pass)
        fail("%s: SELFTEST_STATUS of cycle r%+ld is 0x%08x, expected %u rounds", label, shown[i], result.data,
             final_pass);
    }
    note("%s: r = %lu, last step issued in r%+ld, SELFTEST_STATUS %s", label, r, int64_t(last - r), seen.c_str());

    uint32_t status = bench.read(reg(kStatus));
    if ((status & (kStatusRunBit | kStatusSplitBit)) != (kStatusRunBit | kStatusSplitBit))
      fail("%s: STATUS 0x%08x after RUN, expected RUN and SPLIT", label, status);
    uint32_t faults = bench.read(reg(kFaultStatus)), alarms = bench.read(reg(kAlarmCount));
    if (faults || alarms) fail("%s: FAULT_STATUS 0x%06x and ALARM_COUNT %u, expected 0", label, faults, alarms);
  }
}

// Pulses with CTRL.RUN set. The program is loaded once, and after each pulse RUN is set again right
// after the first accesses, because the TCM keeps the program, so the next pulses fall into the boot
// self-test with the cores running. The last two fall in the middle of the program.
void run_pulses(Bench &bench, Mode mode) {
  if (!power_up(bench, mode)) return;
  auto pulses = std::make_shared<Pulses>();
  drive_pulses(bench, pulses);
  if (!load_program(bench, mode, kModeRecover, 1000000)) return;
  const uint32_t offsets[] = {0, 2, 30, 140, 1500, 9000};
  for (uint32_t offset : offsets) {
    bench.clear_divergence();
    bench.track_divergence(mode != kSplit);
    if (!bench.start()) return;
    char label[96];
    snprintf(label, sizeof label, "pulse %u cycles after RUN, %lu after the release", offset,
             bench.cycle() + offset - bench.functional_release_cycle());
    bench.run(offset);
    if (bench.diverged())
      fail("%s: %s of the checker differs in cycle %lu", label, bench.divergence_signal().c_str(),
           bench.divergence_cycle());
    bench.track_divergence(false);
    Bench::Result status = apply_pulse(bench, pulses, bench.cycle() + 1, label);
    if (((status.data & kStatusTripleBit) != 0) != (mode == kTriple)) fail("%s: STATUS 0x%08x", label, status.data);
    uint32_t faults = bench.read(reg(kFaultStatus));
    if (faults) fail("%s: FAULT_STATUS 0x%06x after the pulse", label, faults);
    if (failure_count()) return;
  }
  bench.run(200);
  run_to_end(bench, mode, "program after the pulses");
}

void tri_run(Bench &bench) { run_pulses(bench, kTriple); }
void split_run(Bench &bench) { run_pulses(bench, kSplit); }

// Pulses around a slow device load: waiting in the commit gate, with its read open on AXI, and near
// its response. The AXI model drops the open read with the reset, as the interconnect must. The
// runs before the load are placed from the distance between RUN and the load's AR in the first run.
void device_pulses(Bench &bench, Mode mode) {
  if (!power_up(bench, mode)) return;
  auto pulses = std::make_shared<Pulses>();
  drive_pulses(bench, pulses);
  auto rise = std::make_shared<uint64_t>(0);
  bench.monitors.push_back([&bench, rise] {
    Vcw_dcls_top *t = bench.top();
    if (!*rise && t->axi_arvalid && (t->axi_araddr & ~0xFFFu) == kSlowBase) *rise = bench.cycle();
  });
  auto quiet = std::make_shared<bool>(false);
  bench.monitors.push_back([&bench, quiet] {
    Vcw_dcls_top *t = bench.top();
    if (*quiet || !bench.functional_in_reset()) return;
    if (t->axi_arvalid || t->axi_awvalid || t->axi_wvalid || t->axi_rready || t->axi_bready) {
      *quiet = true;
      fail("AXI valid or ready high in cycle %lu during the functional reset", bench.cycle());
    }
  });
  const int offsets[] = {2, 3, 60, 395, 398, 401, -12, -6, -3, -1, 0, 1};
  uint64_t from_run = 0;
  for (int offset : offsets) {
    if (!load_program(bench, mode, kModeSlowLoads, 1)) return;
    bench.axi().clear_log();
    *rise = 0;
    if (!bench.start()) return;
    char label[96];
    snprintf(label, sizeof label, "pulse with edge 1 %d cycles from the slow load's AR", offset);
    uint64_t fall;
    if (offset >= 2) {
      if (!bench.run_until([&] { return *rise != 0; }, 5000, "the slow load")) return;
      if (!from_run) from_run = *rise - bench.run_cycle();
      fall = *rise + offset;
    } else {
      fall = bench.run_cycle() + from_run + offset;
    }
    while (bench.cycle() + 1 < fall) bench.tick();
    apply_pulse(bench, pulses, fall, label);
    bench.run(100);
    if (*rise && *rise != bench.run_cycle() + from_run)
      fail("%s: the slow load's AR came in cycle %lu, %lu cycles after RUN, not %lu as in the first run", label, *rise,
           *rise - bench.run_cycle(), from_run);
    for (const AxiAccess &access : bench.axi().log())
      if ((access.addr & ~0xFFFu) == kSlowBase && access.cycle > fall + 3)
        fail("%s: a slow load completed in cycle %lu, after edge 4", label, access.cycle);
    uint32_t faults = bench.read(reg(kFaultStatus));
    if (faults) fail("%s: FAULT_STATUS 0x%06x after the pulse", label, faults);
    if (failure_count()) return;
  }
  run_to_end(bench, mode, "program after the pulses");
}

void tri_device(Bench &bench) { device_pulses(bench, kTriple); }
void lockstep_device(Bench &bench) { device_pulses(bench, kLockstep); }

// points of a recovery where edge 4 of a pulse falls
struct RecoveryStep {
  const char *name;
  bool from_flush;
  int offset;
};

const RecoveryStep kRollbackSteps[] = {
    {"T+4", false, 4}, {"flush+6", true, 6}, {"flush+40", true, 40}, {"flush+66", true, 66}};
const RecoveryStep kForwardSteps[] = {{"T+4", false, 4}, {"flush+6", true, 6}, {"flush+40", true, 40}};

// A flip of one register of the main core, then a pulse whose edge 4 falls in the recovery. The
// reset interrupts it, so RB_INTERRUPTED and the safe state follow, and the cores stay halted. A
// second pulse in the safe state then changes nothing.
void recovery_pulse(Bench &bench, Mode mode, const RecoveryStep &step) {
  RollbackRun run(bench);
  bool ok = run.start(kModeRecover, [&] {
    if (mode != kTriple) return;
    bench.check_write(reg(kMode), 2, "MODE.TRIPLE");
    bench.rst_assert();
    bench.run(6);
    bench.rst_release();
    bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the functional reset");
    bench.wait_init();
    bench.load(program());
    bench.set_word(program(), "mode", kModeRecover);
  });
  if (!ok) return;
  check_mode(bench, mode, "before the flip");
  auto pulses = std::make_shared<Pulses>();
  drive_pulses(bench, pulses);
  bench.run_until([&] { return run.watch->taps.size() >= 2; }, 60000, "two checkpoints");
  bench.run(150);
  size_t flushes = run.watch->flushes.size();
  if (!run.flip_gpr(0, 26, 3)) return;
  if (!bench.run_until([&] { return bench.diverged(); }, 20, "a divergent output after the flip")) return;

  // the alarm exactly four cycles after the main core drove the divergent output
  uint64_t alarm = bench.divergence_cycle() + 4;
  uint64_t base = alarm;
  if (step.from_flush) {
    if (!bench.run_until([&] { return run.watch->flushes.size() > flushes; }, 200, "the flush")) return;
    base = run.watch->flushes.back();
  }
  uint64_t fall = base + step.offset - 3;
  char label[96];
  snprintf(label, sizeof label, "%s pulse with edge 4 at %s (alarm in %lu)", mode_name(mode), step.name, alarm);
  if (fall <= bench.cycle()) {
    fail("%s: cycle %lu already passed", label, fall);
    return;
  }
  schedule(bench, pulses, fall, label);

  // STATUS set up in the cycle of edge 4 is served as without the reset, the next one is the first
  // access after it
  auto reads = bench.burst({{false, reg(kStatus), 0, 0xF}, {false, reg(kStatus), 0, 0xF}}, fall + 3);
  check_pulse(bench, pulses, fall, label);
  uint32_t busy = mode == kTriple ? kStatusForwardBit | kStatusRollbackBit : kStatusRollbackBit;
  if (reads[0].error || !(reads[0].data & busy))
    fail("%s: STATUS 0x%08x%s in the cycle of edge 4, no recovery in progress", label, reads[0].data,
         reads[0].error ? " PSLVERR" : "");
  if (reads[1].setup != fall + 5) fail("%s: second read set up in cycle %lu, expected %lu", label, reads[1].setup, fall + 5);
  if (reads[1].error || !(reads[1].data & kStatusSafeBit) || (reads[1].data & (kStatusRunBit | busy)))
    fail("%s: STATUS 0x%08x%s in the first cycle after the reset, expected SAFE_STATE and no RUN or recovery", label,
         reads[1].data, reads[1].error ? " PSLVERR" : "");
  if (((reads[1].data & kStatusTripleBit) != 0) != (mode == kTriple))
    fail("%s: STATUS 0x%08x, the mode changed in the reset", label, reads[1].data);

  bench.run(20);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (!(status & bit(kFaultRbInterrupted))) fail("%s: FAULT_STATUS 0x%06x without RB_INTERRUPTED", label, status);
  if (!bench.top()->safe_state) fail("%s: safe_state low after the interrupted recovery", label);
  if (mode == kLockstep) {
    bench.check_read(reg(kFaultStatus), label);
    bench.check_read(reg(kFaultFirst), label);
  }

  // a second pulse in the safe state, then RUN
  uint64_t retired = run.watch->retirements, axi = bench.axi().log().size();
  uint64_t again = bench.cycle() + 2;
  schedule(bench, pulses, again, "pulse in the safe state");
  Bench::Result after = first_access(bench, again, "pulse in the safe state");
  check_pulse(bench, pulses, again, "pulse in the safe state");
  if (!(after.data & kStatusSafeBit)) fail("%s: STATUS 0x%08x after the pulse in the safe state", label, after.data);
  check_mode(bench, mode, "after the pulse in the safe state");
  bench.start();
  bench.run(1000);
  if (run.watch->retirements != retired || bench.axi().log().size() != axi)
    fail("%s: cores ran in the safe state after the pulse", label);
}

void lockstep_rollback(Bench &bench) {
  for (const RecoveryStep &step : kRollbackSteps) {
    recovery_pulse(bench, kLockstep, step);
    if (failure_count()) return;
  }
}

void tri_forward(Bench &bench) {
  for (const RecoveryStep &step : kForwardSteps) {
    recovery_pulse(bench, kTriple, step);
    if (failure_count()) return;
  }

  // after a power-on reset the program runs again in triple-core mode
  if (!power_up(bench, kTriple)) return;
  run_to_end(bench, kTriple, "program after the power-on reset");
}

bool flip_register(Bench &bench, int core, int index, int position) {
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

// A flip of one register of one core, and a pulse whose one reset cycle falls one to four cycles
// after the divergent output, before the alarm. The divergence is then still in the comparator
// pipeline when the reset ends, but the comparators and the cores are reset before the alarm and
// its report would fall in or after the quiesce cycle, so nothing is recorded and the program runs
// again. A first run without a pulse places the divergence, counted as the cycle of the main core's
// compared output also for a checker flip. Every later run flips in the same cycle after RUN and must
// have retired as many instructions by then.
void divergence_pulses(Bench &bench, Mode mode, int core) {
  uint64_t flip_offset = 0, divergence = 0, retired_at_flip = 0;
  for (int step = -1; step <= 4; step++) {
    if (!power_up(bench, mode, step >= 0 && step < 4)) return;
    auto pulses = std::make_shared<Pulses>();
    drive_pulses(bench, pulses);
    auto counts = count_retirements(bench, mode);
    if (!load_program(bench, mode, kModeRecover, 1000000)) return;
    bench.clear_divergence();
    bench.track_divergence(true);
    if (!bench.start()) return;
    if (step < 0) {
      bench.run(6000);
      flip_offset = bench.cycle() - bench.run_cycle();
      retired_at_flip = counts->count[0];
      if (!flip_register(bench, core, 26, 3)) return;
      if (!bench.run_until([&] { return bench.diverged(); }, 400, "a divergent output after the flip")) return;
      divergence = bench.divergence_cycle() - bench.run_cycle();
      note("flip %lu cycles after RUN, the main core drives the divergent output %lu cycles after RUN", flip_offset,
           divergence);
      bench.run(40);
      uint32_t status = bench.read(reg(kFaultStatus));
      if (!(status & bit(cw_tlm::kFaultAlarm))) fail("run without a pulse: FAULT_STATUS 0x%06x without ALARM", status);
      continue;
    }

    // the reset cycle falls in cycle d + step + 1 for a divergent output in cycle d
    char label[96];
    snprintf(label, sizeof label, "%s pulse with its reset %d cycles after the divergent output", mode_name(mode),
             step + 1);
    uint64_t flip_cycle = bench.run_cycle() + flip_offset;
    uint64_t fall = bench.run_cycle() + divergence + step + 1 - 4;
    while (bench.cycle() + 10 < fall && bench.cycle() < flip_cycle) bench.tick();
    schedule(bench, pulses, fall, label);
    while (bench.cycle() < flip_cycle) bench.tick();
    if (counts->count[0] != retired_at_flip) {
      fail("%s: %lu retirements at the flip, %lu in the first run", label, counts->count[0], retired_at_flip);
      return;
    }
    if (!flip_register(bench, core, 26, 3)) return;
    bench.track_divergence(false);
    first_access(bench, fall, label, step < 4);
    check_pulse(bench, pulses, fall, label);
    bench.run(40);

    // In the last run the alarm comes in the quiesce cycle, so its report is ignored, but the reset
    // is asserted at the end of the alarm cycle and interrupts the recovery that it started.
    uint32_t status = bench.read(reg(kFaultStatus));
    if (step == 4) {
      uint32_t first = bench.read(reg(kFaultFirst));
      if (status != bit(kFaultRbInterrupted) || first != bit(kFaultRbInterrupted) || !bench.top()->safe_state)
        fail("%s: FAULT_STATUS 0x%06x, FAULT_FIRST 0x%06x, safe_state %d, expected RB_INTERRUPTED alone and the "
             "safe state",
             label, status, first, bench.top()->safe_state);
      return;
    }
    if (status) fail("%s: FAULT_STATUS 0x%06x, expected nothing recorded", label, status);
    bench.check_read(reg(kAlarmCount), label);
    run_to_end(bench, mode, label);
    if (failure_count()) return;
  }
}

void lockstep_divergence(Bench &bench) { divergence_pulses(bench, kLockstep, kCoreMain); }
void tri_divergence(Bench &bench) { divergence_pulses(bench, kTriple, kCoreMain); }
void tri_checker_divergence(Bench &bench) { divergence_pulses(bench, kTriple, kCoreChecker); }

Register reset_pulse_lockstep_divergence("reset_pulse_lockstep_divergence", lockstep_divergence, 2000000);
Register reset_pulse_tri_divergence("reset_pulse_tri_divergence", tri_divergence, 2000000);
Register reset_pulse_tri_checker_divergence("reset_pulse_tri_checker_divergence", tri_checker_divergence, 2000000);
Register reset_pulse_tri_selftest("reset_pulse_tri_selftest", tri_selftest, 2000000);
Register reset_pulse_tri_run("reset_pulse_tri_run", tri_run, 2000000);
Register reset_pulse_tri_device("reset_pulse_tri_device", tri_device, 2000000);
Register reset_pulse_tri_forward("reset_pulse_tri_forward", tri_forward, 2000000);
Register reset_pulse_lockstep_selftest("reset_pulse_lockstep_selftest", lockstep_selftest, 2000000);
Register reset_pulse_lockstep_device("reset_pulse_lockstep_device", lockstep_device, 2000000);
Register reset_pulse_lockstep_rollback("reset_pulse_lockstep_rollback", lockstep_rollback, 2000000);
Register reset_pulse_split_selftest("reset_pulse_split_selftest", split_selftest, 2000000);
Register reset_pulse_split_run("reset_pulse_split_run", split_run, 2000000);
Register reset_pulse_split_periodic("reset_pulse_split_periodic", split_periodic, 2000000);

}  // namespace
