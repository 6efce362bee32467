#include "safety_bench.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);

namespace {

constexpr uint32_t kBoot0 = 0x80002000u;
constexpr uint32_t kBoot1 = 0x8000A000u;
constexpr uint32_t kHandler0 = 0x80002050u;
constexpr uint32_t kHandler1 = 0x8000A050u;
constexpr uint32_t kHandlerBytes = 0x24;

// own-half words that the stubs load
constexpr uint32_t kOwnData0 = 0x80013000u;
constexpr uint32_t kOwnData1 = 0x80018000u;
constexpr uint64_t kPattern0 = 0x0123456789ABCDEFull;
constexpr uint64_t kPattern1 = 0x13579BDF2468ACE0ull;
constexpr uint32_t kOwnCode0 = 0x8000303Cu;
constexpr uint32_t kOwnCode1 = 0x8000B03Cu;
constexpr uint32_t kCodeWord0 = 0x89ABCDEFu;
constexpr uint32_t kCodeWord1 = 0x7654321Fu;

// The first data access of each core goes to the other core's half.
const uint32_t kFirstOther0[] = {
    0x00016297u,  // auipc t0, 0x16
    0x0002b303u,  // ld t1, 0(t0)
};
const uint32_t kFirstOther1[] = {
    0x00006297u,  // auipc t0, 0x6
    0x0052b023u,  // sd t0, 0(t0)
};

// Each core loads its own DTCM half, then touches the other core's halves with every kind of access
// and loops on one of them. The handler steps over a faulting instruction, and after a fetch fault
// returns behind the jalr.
const uint32_t kEveryAccess0[] = {
    0x00011297u,  // auipc t0, 0x11
    0x0002b303u,  // ld t1, 0(t0)
    0x00000397u,  // auipc t2, 0x0
    0x04838393u,  // addi t2, t2, 72
    0x30539073u,  // csrw mtvec, t2
    0x00016e17u,  // auipc t3, 0x16
    0xfece0e13u,  // addi t3, t3, -20
    0x000e3e83u,  // ld t4, 0(t3)
    0x006e3423u,  // sd t1, 8(t3)
    0x006e3eafu,  // amoadd.d t4, t1, (t3)
    0x100e3eafu,  // lr.d t4, (t3)
    0x186e3eafu,  // sc.d t4, t1, (t3)
    0x00008f17u,  // auipc t5, 0x8
    0x000f2e83u,  // lw t4, 0(t5)
    0x000f00e7u,  // jalr ra, 0(t5)
    0x00001517u,  // auipc a0, 0x1
    0x00052583u,  // lw a1, 0(a0)
    0x00140413u,  // addi s0, s0, 1
    0x000e3e83u,  // ld t4, 0(t3)
    0xff9ff06fu,  // j -8
    0x34202ff3u,  // csrr t6, mcause
    0xffff8f93u,  // addi t6, t6, -1
    0x000f9663u,  // bnez t6, 12
    0x34109073u,  // csrw mepc, ra
    0x30200073u,  // mret
    0x34102ff3u,  // csrr t6, mepc
    0x004f8f93u,  // addi t6, t6, 4
    0x341f9073u,  // csrw mepc, t6
    0x30200073u,  // mret
};
const uint32_t kEveryAccess1[] = {
    0x0000e297u,  // auipc t0, 0xe
    0x0002b303u,  // ld t1, 0(t0)
    0x00000397u,  // auipc t2, 0x0
    0x04838393u,  // addi t2, t2, 72
    0x30539073u,  // csrw mtvec, t2
    0x00006e17u,  // auipc t3, 0x6
    0xfece0e13u,  // addi t3, t3, -20
    0x000e3e83u,  // ld t4, 0(t3)
    0x006e3423u,  // sd t1, 8(t3)
    0x086e2eafu,  // amoswap.w t4, t1, (t3)
    0x100e2eafu,  // lr.w t4, (t3)
    0x186e2eafu,  // sc.w t4, t1, (t3)
    0xffff8f17u,  // auipc t5, -0x8
    0x000f2e83u,  // lw t4, 0(t5)
    0x000f00e7u,  // jalr ra, 0(t5)
    0x00001517u,  // auipc a0, 0x1
    0x00052583u,  // lw a1, 0(a0)
    0x00140413u,  // addi s0, s0, 1
    0x006e3423u,  // sd t1, 8(t3)
    0xff9ff06fu,  // j -8
    0x34202ff3u,  // csrr t6, mcause
    0xffff8f93u,  // addi t6, t6, -1
    0x000f9663u,  // bnez t6, 12
    0x34109073u,  // csrw mepc, ra
    0x30200073u,  // mret
    0x34102ff3u,  // csrr t6, mepc
    0x004f8f93u,  // addi t6, t6, 4
    0x341f9073u,  // csrw mepc, t6
    0x30200073u,  // mret
};

// Lockstep: the first data access goes to the upper DTCM half, then the upper ITCM half and an AMO,
// and a loop reads the AMO's result.
const uint32_t kUpperHalves[] = {
    0x00016297u,  // auipc t0, 0x16
    0x0002b303u,  // ld t1, 0(t0)
    0x00008397u,  // auipc t2, 0x8
    0x0003be03u,  // ld t3, 0(t2)
    0x0062beafu,  // amoadd.d t4, t1, (t0)
    0x0002bf03u,  // ld t5, 0(t0)
    0x00140413u,  // addi s0, s0, 1
    0xff9ff06fu,  // j -8
};

enum Kind { kRetired = 0, kException = 1 };

struct Expected {
  uint32_t pc;
  Kind kind;
  int cause;         // exception cause
  uint64_t value;    // mtval of an exception, or the value written
  bool has_value;    // retirement: value is checked
};

Expected retired(uint32_t pc) { return {pc, kRetired, 0, 0, false}; }
Expected retired(uint32_t pc, uint64_t value) { return {pc, kRetired, 0, value, true}; }
Expected fault(uint32_t pc, int cause, uint64_t tval) { return {pc, kException, cause, tval, true}; }

struct Seen {
  uint64_t cycle, step, pc, value, tval;
  int kind, cause;
};

// retire port events of both cores outside their trap handlers
struct Streams {
  const Probe *valid[2] = {}, *pc[2] = {}, *step[2] = {}, *kind[2] = {}, *cause[2] = {}, *data[2] = {},
              *tval[2] = {};
  uint32_t handler[2] = {};
  std::vector<Seen> events[2];
  uint64_t handler_events[2] = {};
};

std::shared_ptr<Streams> watch_streams(Bench &bench) {
  auto streams = std::make_shared<Streams>();
  for (int core = 0; core < 2; core++) {
    Streams &s = *streams;
    s.valid[core] = bench.core_signal(core, "ret_valid");
    s.pc[core] = bench.core_signal(core, "ret_pc");
    s.step[core] = bench.core_signal(core, "ret_step");
    s.kind[core] = bench.core_signal(core, "ret_trap_kind");
    s.cause[core] = bench.core_signal(core, "ret_trap_cause");
    s.data[core] = bench.core_signal(core, "ret_rd_data");
    s.tval[core] = bench.core_signal(core, "ret_trap_tval");
    if (!s.valid[core] || !s.pc[core] || !s.step[core] || !s.kind[core] || !s.cause[core] || !s.data[core] ||
        !s.tval[core]) {
      fail("vpi: retire port of core %d not found", core);
      return nullptr;
    }
  }
  bench.monitors.push_back([&bench, streams] {
    if (bench.functional_in_reset()) return;
    Streams &s = *streams;
    for (int core = 0; core < 2; core++) {
      if (!bench.value(s.valid[core])) continue;
      Seen event{bench.cycle(),
                 bench.value(s.step[core]),
                 bench.value(s.pc[core]),
                 bench.value(s.data[core]),
                 bench.value(s.tval[core]),
                 int(bench.value(s.kind[core])),
                 int(bench.value(s.cause[core]))};
      if (s.handler[core] && event.kind == 0 && event.pc >= s.handler[core] &&
          event.pc < s.handler[core] + kHandlerBytes) {
        s.handler_events[core]++;
        continue;
      }
      s.events[core].push_back(event);
    }
  });
  return streams;
}

void clear_streams(Streams &streams, uint32_t handler0, uint32_t handler1) {
  for (int core = 0; core < 2; core++) {
    streams.events[core].clear();
    streams.handler_events[core] = 0;
  }
  streams.handler[0] = handler0;
  streams.handler[1] = handler1;
}

// the first events of one core against the list, in order
void expect_events(const Streams &streams, int core, const std::vector<Expected> &expected, const char *what) {
  const std::vector<Seen> &seen = streams.events[core];
  if (seen.size() < expected.size()) {
    fail("%s: core %d reported %zu events, expected at least %zu", what, core, seen.size(), expected.size());
    return;
  }
  for (size_t i = 0; i < expected.size(); i++) {
    const Seen &event = seen[i];
    const Expected &want = expected[i];
    bool ok = event.pc == want.pc && event.kind == int(want.kind);
    if (want.kind == kException) ok = ok && event.cause == want.cause && event.tval == want.value;
    if (want.kind == kRetired && want.has_value) ok = ok && event.value == want.value;
    if (!ok) {
      fail("%s: core %d event %zu in cycle %lu is pc 0x%lx kind %d cause %d value 0x%lx tval 0x%lx, expected pc "
           "0x%x %s %d 0x%lx",
           what, core, i, event.cycle, event.pc, event.kind, event.cause, event.value, event.tval, want.pc,
           want.kind == kException ? "exception" : "retirement", want.cause, want.value);
      return;
    }
  }
  note("%s: core %d, first %zu events as expected, the first in cycle %lu", what, core, expected.size(),
       seen[0].cycle);
}

bool write_words(Bench &bench, uint32_t address, const uint32_t *words, size_t count) {
  for (size_t i = 0; i < count; i++) {
    uint32_t window = address >= kDtcmBase ? kApbDtcm + (address - kDtcmBase) : kApbItcm + (address - kItcmBase);
    if (!bench.write(window + 4 * uint32_t(i), words[i])) {
      fail("boot: window write to 0x%08x answered PSLVERR", address + 4 * uint32_t(i));
      return false;
    }
  }
  return true;
}

bool write_data(Bench &bench) {
  const uint32_t data0[] = {uint32_t(kPattern0), uint32_t(kPattern0 >> 32)};
  const uint32_t data1[] = {uint32_t(kPattern1), uint32_t(kPattern1 >> 32)};
  return write_words(bench, kOwnData0, data0, 2) && write_words(bench, kOwnData1, data1, 2) &&
         write_words(bench, kOwnCode0, &kCodeWord0, 1) && write_words(bench, kOwnCode1, &kCodeWord1, 1);
}

// MODE and CTRL.RUN in back-to-back transfers, the cores leaving boot hold right behind the MODE write
void mode_and_run(Bench &bench, uint32_t mode, const char *what) {
  std::vector<Bench::Result> results = bench.burst({{true, reg(kMode), mode, 0xF}, {true, reg(kCtrl), 1, 0xF}});
  if (results[0].error || results[1].error)
    fail("%s: MODE %u set up in cycle %lu and CTRL.RUN in %lu answered %s and %s", what, mode, results[0].setup,
         results[1].setup, results[0].error ? "PSLVERR" : "OKAY", results[1].error ? "PSLVERR" : "OKAY");
  else if (results[1].setup != results[0].setup + 2)
    fail("%s: CTRL.RUN set up in cycle %lu, not two cycles after MODE in %lu", what, results[1].setup,
         results[0].setup);
}

// a MODE write while the cores run is refused and leaves MODE and STATUS.SPLIT as they were
void refused_mode(Bench &bench, uint32_t kept, const char *what) {
  Bench::Result result = bench.access(true, reg(kMode), kept ^ 1);
  if (!result.error || !result.expected_error)
    fail("%s: MODE write of %u while CTRL.RUN is set %s, the model expects %s", what, kept ^ 1,
         result.error ? "refused" : "accepted", result.expected_error ? "PSLVERR" : "acceptance");
  uint32_t mode = bench.read(reg(kMode));
  uint32_t status = bench.read(reg(kStatus));
  if (mode != kept || ((status >> 2) & 1) != kept)
    fail("%s: MODE 0x%x and STATUS 0x%08x after the refused write, expected MODE %u", what, mode, status, kept);
}

void expect_quiet(Bench &bench, const char *what) {
  uint32_t faults = bench.read(reg(kFaultStatus));
  uint32_t alarms = bench.read(reg(kAlarmCount));
  if (faults || alarms) fail("%s: FAULT_STATUS 0x%06x and ALARM_COUNT %u, expected zero", what, faults, alarms);
  bench.check_read(reg(kFaultStatus), what);
  if (bench.safe_state_seen()) fail("%s: safe_state in cycle %lu", what, bench.safe_state_cycle());
}

void functional_reset(Bench &bench) {
  bench.rst_assert();
  bench.run(6);
  bench.rst_release();
  bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the end of the functional reset");
}

// events after a cycle, of one pc
size_t count_after(const Streams &streams, int core, uint64_t cycle, uint32_t pc, int kind, int cause) {
  size_t count = 0;
  for (const Seen &event : streams.events[core])
    if (event.cycle > cycle && event.pc == pc && event.kind == kind && (kind == 0 || event.cause == cause)) count++;
  return count;
}

size_t exceptions(const Streams &streams, int core) {
  size_t count = 0;
  for (const Seen &event : streams.events[core])
    if (event.kind != 0) count++;
  return count;
}

std::vector<Expected> first_other(int core) {
  if (core == 0)
    return {retired(kBoot0, 0x80018000u), fault(kBoot0 + 4, 5, 0x80018000u), fault(0, 1, 0)};
  return {retired(kBoot1, 0x80010000u), fault(kBoot1 + 4, 7, 0x80010000u), fault(0, 1, 0)};
}

std::vector<Expected> every_access(int core) {
  uint32_t boot = core ? kBoot1 : kBoot0;
  uint32_t other = core ? 0x80010000u : 0x80018000u;
  uint32_t other_code = core ? 0x80002030u : 0x8000A030u;
  uint32_t own_code = core ? kOwnCode1 : kOwnCode0;
  uint64_t pattern = core ? kPattern1 : kPattern0;
  uint64_t code_word = uint64_t(int64_t(int32_t(core ? kCodeWord1 : kCodeWord0)));
  std::vector<Expected> list = {
      retired(boot, (core ? 0x80018000u : 0x80013000u)),
      retired(boot + 0x04, pattern),
      retired(boot + 0x08, boot + 0x08),
      retired(boot + 0x0C, boot + 0x50),
      retired(boot + 0x10),
      retired(boot + 0x14, boot + 0x14 + (core ? 0x6000u : 0x16000u)),
      retired(boot + 0x18, other),
      fault(boot + 0x1C, 5, other),
      fault(boot + 0x20, 7, other + 8),
      fault(boot + 0x24, 7, other),
      fault(boot + 0x28, 5, other),
      fault(boot + 0x2C, 7, other),
      retired(boot + 0x30, other_code),
      fault(boot + 0x34, 5, other_code),
      retired(boot + 0x38, boot + 0x3C),
      fault(other_code, 1, other_code),
      retired(boot + 0x3C, own_code),
      retired(boot + 0x40, code_word),
  };
  // two rounds of the loop
  for (uint64_t round = 1; round <= 2; round++) {
    list.push_back(retired(boot + 0x44, round));
    list.push_back(fault(boot + 0x48, core ? 7 : 5, core ? other + 8 : other));
    list.push_back(retired(boot + 0x4C));
  }
  return list;
}

std::vector<Expected> upper_halves() {
  uint64_t code = uint64_t(kEveryAccess1[2]) | uint64_t(kEveryAccess1[3]) << 32;
  std::vector<Expected> list = {
      retired(kBoot0, 0x80018000u),      retired(kBoot0 + 0x04, kPattern1), retired(kBoot0 + 0x08, 0x8000A008u),
      retired(kBoot0 + 0x0C, code),      retired(kBoot0 + 0x10, kPattern1),
  };
  for (uint64_t round = 1; round <= 3; round++) {
    list.push_back(retired(kBoot0 + 0x14, 2 * kPattern1));
    list.push_back(retired(kBoot0 + 0x18, round));
    list.push_back(retired(kBoot0 + 0x1C));
  }
  return list;
}

// Split mode entered with MODE.SPLIT written right before CTRL.RUN, and each core's first data access
// made to the other core's half, then every kind of access to the other halves, a refused MODE write
// while the cores run, and after a functional reset lockstep mode with its first access in the upper
// halves, and split mode once more.
void split_entry(Bench &bench) {
  compare_safety_outputs(bench);
  auto streams = watch_streams(bench);
  if (!streams) return;
  bench.track_divergence(false);
  bench.power_on();
  if (!bench.wait_init()) return;
  bench.check_write(reg(kBootAddr), kBoot0, "BOOT_ADDR");
  bench.check_write(reg(kBootAddr1), kBoot1, "BOOT_ADDR1");

  // split, the first data access of both cores in the other half
  const char *what = "split, first access";
  if (!write_data(bench) || !write_words(bench, kBoot0, kFirstOther0, 2) || !write_words(bench, kBoot1, kFirstOther1, 2))
    return;
  clear_streams(*streams, 0, 0);
  mode_and_run(bench, 1, what);
  bench.run(150);
  for (int core = 0; core < 2; core++) expect_events(*streams, core, first_other(core), what);
  expect_quiet(bench, what);

  // split again after a functional reset, every kind of access, and a MODE write while running
  what = "split, every access";
  functional_reset(bench);
  if (!write_data(bench) || !write_words(bench, kBoot0, kEveryAccess0, std::size(kEveryAccess0)) ||
      !write_words(bench, kBoot1, kEveryAccess1, std::size(kEveryAccess1)))
    return;
  clear_streams(*streams, kHandler0, kHandler1);
  mode_and_run(bench, 1, what);
  bench.run(400);
  for (int core = 0; core < 2; core++) expect_events(*streams, core, every_access(core), what);
  uint64_t refused = bench.cycle();
  refused_mode(bench, 1, what);
  bench.run(200);
  if (count_after(*streams, 0, refused + 20, kBoot0 + 0x48, 1, 5) < 3 ||
      count_after(*streams, 1, refused + 20, kBoot1 + 0x48, 1, 7) < 3)
    fail("%s: the loops' accesses to the other halves did not keep faulting after the refused MODE write", what);
  for (int core = 0; core < 2; core++)
    if (count_after(*streams, core, refused + 20, (core ? kBoot1 : kBoot0) + 0x44, 0, 0) < 3)
      fail("%s: core %d stopped looping after the refused MODE write", what, core);
  expect_quiet(bench, what);

  // lockstep after split mode ran, the first access in the upper halves
  what = "lockstep after split";
  functional_reset(bench);
  if (!write_data(bench) || !write_words(bench, kBoot0, kUpperHalves, std::size(kUpperHalves))) return;
  clear_streams(*streams, 0, 0);
  mode_and_run(bench, 0, what);

  // Split mode is still in effect in boot hold, where the checker can hold core 1's boot state, so
  // the two cores are compared from the first cycle out of boot hold.
  bench.clear_divergence();
  bench.track_divergence(true);
  bench.run(200);
  expect_events(*streams, 0, upper_halves(), what);
  refused = bench.cycle();
  refused_mode(bench, 0, what);
  bench.run(200);
  if (exceptions(*streams, 0) || exceptions(*streams, 1))
    fail("%s: %zu exceptions on the main core and %zu on the checker, expected none", what, exceptions(*streams, 0),
         exceptions(*streams, 1));
  if (count_after(*streams, 0, refused + 20, kBoot0 + 0x14, 0, 0) < 3)
    fail("%s: the loop stopped after the refused MODE write", what);
  if (bench.diverged())
    fail("%s: %s of the checker differs from the main core in cycle %lu", what, bench.divergence_signal().c_str(),
         bench.divergence_cycle());
  bench.track_divergence(false);
  expect_quiet(bench, what);

  // split once more after the lockstep run
  what = "split after lockstep";
  functional_reset(bench);
  if (!write_data(bench) || !write_words(bench, kBoot0, kFirstOther0, 2) || !write_words(bench, kBoot1, kFirstOther1, 2))
    return;
  clear_streams(*streams, 0, 0);
  mode_and_run(bench, 1, what);
  bench.run(150);
  for (int core = 0; core < 2; core++) expect_events(*streams, core, first_other(core), what);
  expect_quiet(bench, what);
}

Register split_entry_first_access("split_entry_first_access", split_entry, 400000);

}  // namespace
