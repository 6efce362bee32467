#include "rollback_run.h"

using namespace cw_tlm;

uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);
void compare_safety_outputs(Bench &bench);

namespace {

constexpr uint32_t kWatchdogBit = 1u << cw_tlm::kFaultWatchdog;
constexpr uint32_t kTimeoutBit = 1u << cw_tlm::kFaultBusTimeout;

// rv64 encodings for the short stubs written into the ITCM
uint32_t lui(int rd, uint32_t upper) { return (upper & 0xFFFFF) << 12 | uint32_t(rd) << 7 | 0x37; }
uint32_t itype(uint32_t opcode, int funct3, int rd, int rs1, int immediate) {
  return (uint32_t(immediate) & 0xFFF) << 20 | uint32_t(rs1) << 15 | uint32_t(funct3) << 12 | uint32_t(rd) << 7 |
         opcode;
}
uint32_t store(int funct3, int rs2, int rs1, int offset) {
  uint32_t immediate = uint32_t(offset) & 0xFFF;
  return (immediate >> 5) << 25 | uint32_t(rs2) << 20 | uint32_t(rs1) << 15 | uint32_t(funct3) << 12 |
         (immediate & 0x1F) << 7 | 0x23;
}
uint32_t bne_back(int rs1, int words) {
  uint32_t offset = uint32_t(-4 * words) & 0x1FFF;
  return ((offset >> 12) & 1) << 31 | ((offset >> 5) & 0x3F) << 25 | uint32_t(rs1) << 15 | 1u << 12 |
         ((offset >> 1) & 0xF) << 8 | ((offset >> 11) & 1) << 7 | 0x63;
}

constexpr int kT0 = 5, kT1 = 6, kT2 = 7, kT3 = 28;
constexpr uint32_t kJumpSelf = 0x0000006F;
constexpr int kHandlerWord = 32;

// rd = 32-bit address with the upper half clear
void address(std::vector<uint32_t> &code, int rd, uint32_t value) {
  code.push_back(lui(rd, value >> 12));
  code.push_back(itype(0x13, 0, rd, rd, int(value & 0xFFF)));
  code.push_back(itype(0x13, 1, rd, rd, 32));
  code.push_back(itype(0x13, 5, rd, rd, 32));
}

// One core word store of value to target after a short loop, then the end store with code 0.
// A trap ends the test with 0x100 plus the cause.
std::vector<uint32_t> store_stub(uint32_t target, uint32_t value) {
  std::vector<uint32_t> code;
  address(code, kT2, kItcmBase + 4 * kHandlerWord);
  code.push_back(itype(0x73, 1, 0, kT2, 0x305));
  address(code, kT0, target);
  code.push_back(lui(kT1, (value + 0x800) >> 12));
  code.push_back(itype(0x1B, 0, kT1, kT1, int(value & 0xFFF) - ((value & 0x800) ? 0x1000 : 0)));
  code.push_back(itype(0x13, 0, kT2, 0, 40));
  code.push_back(itype(0x13, 0, kT2, kT2, -1));
  code.push_back(bne_back(kT2, 1));
  code.push_back(store(2, kT1, kT0, 0));
  code.push_back(lui(kT3, kEndAddr >> 12));
  code.push_back(store(3, 0, kT3, 0));
  code.push_back(kJumpSelf);
  while (code.size() < kHandlerWord) code.push_back(kJumpSelf);
  code.push_back(itype(0x73, 2, kT2, 0, 0x342));
  code.push_back(itype(0x13, 0, kT2, kT2, 0x100));
  code.push_back(lui(kT3, kEndAddr >> 12));
  code.push_back(store(3, kT2, kT3, 0));
  code.push_back(kJumpSelf);
  return code;
}

// Boots the stub and returns the cycle in which the main core presents its store.
uint64_t boot_stub(Bench &bench, uint32_t target, uint32_t value, const std::function<void()> &before_run = nullptr) {
  const Probe *valid = bench.core_signal(0, "dev_req_valid");
  const Probe *write = bench.core_signal(0, "dev_req_write");
  const Probe *addr = bench.core_signal(0, "dev_req_addr");
  if (!valid || !write || !addr) return 0;
  bench.axi().clear_end();
  bench.axi().clear_log();
  bench.power_on();
  if (!bench.wait_init()) return 0;
  std::vector<uint32_t> code = store_stub(target, value);
  for (size_t i = 0; i < code.size(); i++)
    if (!bench.write(kApbItcm + 4 * uint32_t(i), code[i])) {
      fail("stub: window write %zu answered PSLVERR", i);
      return 0;
    }
  if (before_run) before_run();
  if (!bench.start()) return 0;
  uint64_t presented = 0;
  bench.run_until(
      [&] {
        if (bench.value(valid) && bench.value(write) && bench.value(addr) == target) presented = bench.cycle();
        return presented != 0;
      },
      4000, "the stub's store");
  return presented;
}

// Cycles from the presentation to the cycle in which the store reaches the register block, one after
// the commit that the model places (t+5 without a forced checkpoint to wait for).
uint64_t arrival_delay(Bench &bench, std::unique_ptr<RecoveryWatch> &watch, uint32_t target, uint32_t value,
                       const std::function<void()> &before_run = nullptr) {
  if (!bench.model().recovery()) return 5;
  if (!watch) watch.reset(new RecoveryWatch(bench));
  uint64_t presented = boot_stub(bench, target, value, before_run);
  if (!presented) return 0;
  Recovery *model = bench.model().recovery();
  bench.run_until([&] { return model->commit_cycle() >= presented; }, 400, "the model's commit of the store");
  uint64_t delay = model->commit_cycle() + 1 - presented;
  note("store to 0x%08x committed %lu cycles after its presentation", target, delay - 1);
  return delay;
}

uint64_t wait_end(Bench &bench) {
  bench.run_until([&] { return bench.axi().end_seen(); }, 4000, "the end store of the stub");
  return bench.axi().end_seen() ? bench.axi().end_code() : ~0ull;
}

// CW_LOCK_KEY1 from APB set up before, with and after the core's CW_LOCK_KEY2 reaching the block
void lock_keys_apb_core(Bench &bench) {
  std::unique_ptr<RecoveryWatch> watch;
  uint64_t delay = arrival_delay(bench, watch, kRegsBase + kLock, kLockKey2);
  if (!delay) return;
  for (int offset = -1; offset <= 1; offset++) {
    uint64_t presented = boot_stub(bench, kRegsBase + kLock, kLockKey2);
    if (!presented) return;
    Bench::Result key = bench.access(true, reg(kLock), kLockKey1, 0xF, presented + delay + offset);
    uint64_t code = wait_end(bench);
    uint32_t lock = bench.read(reg(kLock));
    uint32_t expected = offset <= 0 ? 1 : 0;
    if (key.error || code != 0 || lock != expected)
      fail("APB key 1 set up %d cycles from the core's key 2: LOCK 0x%x, end code 0x%lx%s, expected LOCK %u", offset,
           lock, code, key.error ? ", APB PSLVERR" : "", expected);
  }
}

// the second key from APB around a core write to a locked register
void lock_key_locked_write(Bench &bench) {
  const uint32_t period = 0x33;
  std::unique_ptr<RecoveryWatch> watch;
  uint64_t delay = arrival_delay(bench, watch, kRegsBase + kErrpinPeriod, period);
  if (!delay) return;
  for (int offset = -1; offset <= 1; offset++) {
    uint64_t presented = boot_stub(bench, kRegsBase + kErrpinPeriod, period);
    if (!presented) return;
    uint64_t arrival = presented + delay;
    auto keys = bench.burst({{true, reg(kLock), kLockKey1, 0xF}, {true, reg(kLock), kLockKey2, 0xF}},
                            arrival + offset - 2);
    uint64_t code = wait_end(bench);
    uint32_t lock = bench.read(reg(kLock));
    uint32_t value = bench.read(reg(kErrpinPeriod));

    // served after the second key the core write fails, served before it breaks the sequence
    bool after_key = offset <= 0;
    uint32_t want_lock = after_key ? 1 : 0;
    uint32_t want_value = after_key ? 0x400 : period;
    uint64_t want_code = after_key ? 0x107 : 0;
    if (keys[0].error || keys[1].error || lock != want_lock || value != want_value || code != want_code)
      fail("APB key 2 set up %d cycles from the core's ERRPIN_PERIOD write: LOCK %u, ERRPIN_PERIOD 0x%x, end code "
           "0x%lx, expected %u, 0x%x, 0x%lx",
           offset, lock, value, code, want_lock, want_value, want_code);
  }
}

// APB and core watchdog kicks taking effect in the same cycle
void kick_apb_core(Bench &bench) {
  std::unique_ptr<RecoveryWatch> watch;
  auto setup = [&](uint32_t minimum) {
    return [&bench, minimum] {
      bench.write(reg(kWdgMin), minimum);
      bench.write(reg(kWdgMax), 0x100000);
      bench.write(reg(kWdgCtrl), 1);
    };
  };
  uint64_t delay = arrival_delay(bench, watch, kRegsBase + kWdgKick, kKickKey, setup(2));
  if (!delay) return;
  for (uint32_t minimum : {2u, 1u}) {
    uint64_t presented = boot_stub(bench, kRegsBase + kWdgKick, kKickKey, setup(minimum));
    if (!presented) return;
    uint64_t arrival = presented + delay;
    Bench::Result kick = bench.access(true, reg(kWdgKick), kKickKey, 0xF, arrival);
    bool early = minimum >= 2;

    // the safe state halts the core before its end store
    if (early)
      bench.run(60);
    else
      wait_end(bench);
    uint32_t status = bench.read(reg(kFaultStatus));
    if (kick.error || bench.safe_state_seen() != early || (status & kWatchdogBit) != (early ? kWatchdogBit : 0))
      fail("WDG_MIN %u, both kicks in cycle %lu: safe_state %d, FAULT_STATUS 0x%05x, expected the core kick %s", minimum,
           arrival, bench.safe_state_seen(), status, early ? "early" : "valid");
    if (early && bench.safe_state_seen() && bench.safe_state_cycle() > arrival + 4)
      fail("WDG_MIN 2: safe_state in cycle %lu, the core kick took effect in cycle %lu", bench.safe_state_cycle(),
           arrival + 1);
    if (early && bench.read(reg(kFaultFirst)) != kWatchdogBit)
      fail("WDG_MIN 2: FAULT_FIRST 0x%05x, expected WATCHDOG alone", bench.read(reg(kFaultFirst)));
  }
}

// a core register write reaching the block two, one and zero cycles before edge 4 of a functional reset
void reset_core_register(Bench &bench) {
  const uint32_t debug = 0x80000A00u;
  std::unique_ptr<RecoveryWatch> watch;
  uint64_t delay = arrival_delay(bench, watch, kRegsBase + kDebugAddr, debug);
  if (!delay) return;
  auto fall = std::make_shared<uint64_t>(0);
  bench.monitors.push_back([&bench, fall] {
    if (*fall && bench.cycle() == *fall) bench.rst_assert();
    if (*fall && bench.cycle() == *fall + 10) {
      bench.rst_release();
      *fall = 0;
    }
  });

  // edge 4 ends cycle fall + 3
  for (int before = 1; before >= -1; before--) {
    uint64_t presented = boot_stub(bench, kRegsBase + kDebugAddr, debug);
    if (!presented) return;
    uint64_t arrival = presented + delay;
    *fall = arrival + before - 3;
    bench.run_until([&] { return bench.functional_in_reset(); }, 40, "the functional reset");
    bench.run_until([&] { return !bench.functional_in_reset(); }, 40, "the functional release");
    uint32_t seen = bench.read(reg(kDebugAddr));
    uint32_t expected = before >= 0 ? debug : kDebugAddrReset;
    if (seen != expected)
      fail("core DEBUG_ADDR write reaching the block in cycle %lu, edge 4 at the end of cycle %lu: DEBUG_ADDR 0x%08x, "
           "expected 0x%08x",
           arrival, arrival + before, seen, expected);
  }
}

// slow device loads whose response handshake falls on either side of the bus timeout
struct SlowRun {
  uint64_t issued = 0;
  uint64_t handshake = 0;
};

std::shared_ptr<SlowRun> watch_slow_read(Bench &bench) {
  auto run = std::make_shared<SlowRun>();
  bench.monitors.push_back([&bench, run] {
    Vcw_dcls_top *t = bench.top();
    if (!run->issued && t->axi_arvalid && t->axi_araddr == kSlowBase) run->issued = bench.cycle();
    if (run->issued && !run->handshake && t->axi_rvalid && t->axi_rready) run->handshake = bench.cycle();
  });
  return run;
}

void timeout_response(Bench &bench) {
  const uint32_t timeout = 40;
  bench.options().lat_min = bench.options().lat_max = 0;
  bench.options().ready_pct = 100;
  auto run = watch_slow_read(bench);

  // a first run places the handshake for a known latency
  int latency = 20;
  int seen_before = 0, seen_after = 0;
  for (int pass = 0; pass < 3; pass++) {
    *run = SlowRun();
    bench.options().slow_latency = latency;
    bench.power_on();
    bench.axi().clear_end();
    if (!boot_program(bench, kModeSlowLoads, [&] { bench.write(reg(kBusTimeout), timeout); })) return;
    bench.run_until([&] { return bench.axi().end_seen(); }, 20000, "the end of the slow load program");
    int64_t margin = int64_t(run->handshake) - int64_t(run->issued);
    uint32_t traps = read_dtcm(bench, "trap_count"), cause = read_dtcm(bench, "trap_cause");
    uint32_t status = bench.read(reg(kFaultStatus)), address = bench.read(reg(kBusErrAddr));
    note("slow latency %d: read issued in cycle %lu, response handshake a + %ld, %u traps, FAULT_STATUS 0x%05x", latency,
         run->issued, margin, traps, status);
    if (!run->issued || !run->handshake) {
      fail("slow latency %d: no read or no response handshake seen", latency);
      return;
    }
    if (pass > 0) {
      bool in_time = margin <= int64_t(timeout) - 2;
      (in_time ? seen_before : seen_after)++;
      if (in_time && (traps != 0 || (status & kTimeoutBit)))
        fail("handshake in cycle a + %ld with BUS_TIMEOUT %u: %u access faults, FAULT_STATUS 0x%05x, expected a normal "
             "completion",
             margin, timeout, traps, status);
      if (!in_time && (traps != 2 || cause != 5 || !(status & kTimeoutBit) || address != kSlowBase + 8))
        fail("handshake in cycle a + %ld with BUS_TIMEOUT %u: %u access faults, cause %u, FAULT_STATUS 0x%05x, "
             "BUS_ERR_ADDR 0x%08x, expected two load access faults and a timeout at 0x%08x",
             margin, timeout, traps, cause, status, address, kSlowBase + 8);
    }
    latency += int(timeout) - 2 - int(margin) + (pass == 1 ? 1 : 0);
  }
  if (seen_before != 1 || seen_after != 1) fail("the handshakes did not land on both sides of the timeout");
}

// a bus timeout report made in the cycle before the quiesce cycle of a functional reset, in it, and later
void reset_fault_report(Bench &bench) {
  const uint32_t timeout = 40;
  bench.options().slow_latency = 400;
  auto run = watch_slow_read(bench);
  auto fall = std::make_shared<uint64_t>(0);
  bench.monitors.push_back([&bench, fall] {
    if (*fall && bench.cycle() == *fall) bench.rst_assert();
    if (*fall && bench.cycle() == *fall + 10) bench.rst_release();
  });

  // the report is made in cycle a + BUS_TIMEOUT, the quiesce cycle is fall + 3
  for (int after_fall = 1; after_fall <= 4; after_fall++) {
    *run = SlowRun();
    *fall = 0;
    bench.power_on();
    bench.axi().clear_end();
    if (!boot_program(bench, kModeSlowLoads, [&] { bench.write(reg(kBusTimeout), timeout); })) return;
    bench.run_until([&] { return run->issued != 0; }, 4000, "the slow device read");
    if (!run->issued) return;
    uint64_t report = run->issued + timeout;
    *fall = report - uint64_t(after_fall);
    bench.run_until([&] { return bench.functional_in_reset(); }, 80, "the functional reset");
    bench.run_until([&] { return !bench.functional_in_reset(); }, 40, "the functional release");
    uint32_t status = bench.read(reg(kFaultStatus)), address = bench.read(reg(kBusErrAddr));
    bool recorded = after_fall <= 2;
    if (bool(status & kTimeoutBit) != recorded || address != (recorded ? kSlowBase : 0))
      fail("timeout report in cycle fall + %d: FAULT_STATUS 0x%05x, BUS_ERR_ADDR 0x%08x, expected the report %s",
           after_fall, status, address, recorded ? "recorded" : "ignored");
  }
}

// SAFE_REQ placed so that safe_state rises from one cycle before to three cycles after the commit of
// an AXI store. The write's valid rises two cycles after its commit at the earliest.
void safe_state_commit(Bench &bench) {
  const uint32_t target = kRamBase + 0x40, value = 0x5A5A0001u, timeout = 32;
  const uint32_t safe_request = 1u << cw_tlm::kFaultSafeReq;
  auto before_run = [&bench, timeout] { bench.write(reg(kBusTimeout), timeout); };

  // The recovery watch fails a committed AXI access that is answered without its request unless a late
  // response is open, and has no rule for one cut by the safe state, so it only places the commit here.
  uint64_t delay = 0;
  {
    size_t monitors = bench.monitors.size();
    std::unique_ptr<RecoveryWatch> watch;
    delay = arrival_delay(bench, watch, target, value, before_run);
    bench.monitors.resize(monitors);
  }
  if (!delay) return;

  // first answer to the main core's device access
  const Probe *response = bench.core_signal(0, "dev_rsp_valid");
  auto answered = std::make_shared<uint64_t>(0);
  bench.monitors.push_back([&bench, response, answered] {
    if (!*answered && bench.value(response)) *answered = bench.cycle();
  });

  for (int after_commit = -1; after_commit <= 3; after_commit++) {
    uint64_t presented = boot_stub(bench, target, value, before_run);
    if (!presented) return;
    uint64_t commit = presented + delay - 1;
    uint64_t safe = commit + uint64_t(after_commit);
    *answered = 0;

    // the SAFE_REQ bit and safe_state follow two cycles after the write takes effect
    bench.access(true, reg(kSafeReq), kSafeReqKey, 0xF, safe - 2);
    bench.run(timeout + 40);
    uint32_t status = bench.read(reg(kFaultStatus)), first = bench.read(reg(kFaultFirst));
    uint32_t address = bench.read(reg(kBusErrAddr));
    uint64_t rises = bench.axi_valid_rises_after(0), late = bench.axi_valid_rises_after(safe);
    bool written = false;
    for (const AxiAccess &access : bench.axi().log())
      written |= access.write && access.addr == target && uint32_t(access.data) == value;
    char label[96];
    snprintf(label, sizeof label, "safe_state %d cycles after the commit of the AXI store", after_commit);
    note("%s: %lu valid rises, store %s, answer in cycle %lu, commit in cycle %lu", label, rises,
         written ? "completed" : "not seen", *answered, commit);

    if (!bench.safe_state_seen() || bench.safe_state_cycle() != safe)
      fail("%s: safe_state in cycle %lu, expected %lu", label, bench.safe_state_cycle(), safe);
    if (late) fail("%s: %lu AXI valid rises after cycle %lu", label, late, safe);
    if (status != safe_request || first != safe_request || address != 0)
      fail("%s: FAULT_STATUS 0x%05x, FAULT_FIRST 0x%05x, BUS_ERR_ADDR 0x%08x, expected SAFE_REQ alone and no address",
           label, status, first, address);
    if (after_commit <= 1 && rises) fail("%s: the store was issued", label);

    // committed but never issued, answered when a timeout would have answered it, with the valid of
    // cycle a two cycles after the commit
    if (after_commit == 1 && *answered != commit + 2 + timeout)
      fail("%s: the core was answered in cycle %lu, expected %lu (a + BUS_TIMEOUT)", label, *answered,
           commit + 2 + timeout);
    if (after_commit == 3 && (rises != 1 || !written)) fail("%s: the store was not issued and completed once", label);
    if (rises && !written) fail("%s: the issued store did not complete on the bus", label);
  }
}

// safe_state, err_pin and fault_irq while the functional reset alone is asserted and after it. The
// model does not see the window's TCM_CORR report, so fault_irq is checked against the rule itself.
void outputs_through_reset(Bench &bench) {
  const uint32_t period = 5, spare = kApbDtcm + 0xF000;
  const Probe *retired = bench.core_signal(0, "ret_valid");
  auto watching = std::make_shared<bool>(false);
  auto irq = std::make_shared<std::map<uint64_t, bool>>();
  auto levels = std::make_shared<std::vector<bool>>();
  bench.monitors.push_back([&bench, watching, irq, levels] {
    if (!*watching) return;
    Vcw_dcls_top *top = bench.top();
    (*irq)[bench.cycle()] = top->fault_irq;
    if (bench.functional_in_reset()) levels->push_back(top->err_pin);
    if (bool(top->err_pin) != bench.model().err_pin() || bool(top->safe_state) != bench.model().safe_state()) {
      *watching = false;
      fail("cycle %lu%s: err_pin %d safe_state %d, the model expects %d and %d", bench.cycle(),
           bench.functional_in_reset() ? " of the functional reset" : "", top->err_pin, top->safe_state,
           bench.model().err_pin(), bench.model().safe_state());
    }
  });

  bench.power_on();
  bool booted = boot_program(bench, kModeIdle, [&] {
    bench.write(reg(kErrpinPeriod), period);
    bench.write(reg(kFaultIrqEn), 1);
    bench.write(reg(kEccInject), 1);
    bench.write(spare, 0x1234);
    bench.read(spare);
  });
  if (!booted) return;
  *watching = true;
  bench.run(200);
  if (!bench.top()->fault_irq) fail("no fault_irq after a corrected window read with FAULT_IRQ_EN.CORRECTED");

  // first reset: fault_irq follows a W1C made during it, err_pin holds its level
  bench.rst_assert();
  bench.run_until([&] { return bench.functional_in_reset(); }, 10, "the functional reset");
  bench.run(4);
  Bench::Result clear = bench.access(true, reg(kFaultStatus), 1u << cw_tlm::kFaultTcmCorr);
  bench.run(10);
  bool before = (*irq)[clear.setup], after = (*irq)[clear.setup + 1];
  if (clear.error || !before || after)
    fail("W1C of TCM_CORR set up in cycle %lu of the functional reset: fault_irq %d in that cycle and %d in the next, "
         "expected high and then low",
         clear.setup, before, after);
  bench.rst_release();
  bench.run_until([&] { return !bench.functional_in_reset(); }, 10, "the functional release");
  for (bool level : *levels)
    if (level != levels->front()) {
      fail("err_pin changed level during the functional reset");
      break;
    }
  bench.run(50);
  bench.start();
  bench.run(100);
  if (bench.safe_state_seen()) fail("safe_state after the first functional reset");

  // second reset: SAFE_REQ during it, then RUN again with the cores held
  bench.rst_assert();
  bench.run_until([&] { return bench.functional_in_reset(); }, 10, "the functional reset");
  bench.run(2);
  Bench::Result request = bench.access(true, reg(kSafeReq), kSafeReqKey);
  bench.run(10);
  if (request.error || !bench.safe_state_seen() || bench.safe_state_cycle() != request.setup + 2)
    fail("SAFE_REQ set up in cycle %lu of the functional reset: safe_state %s cycle %lu, expected in cycle %lu",
         request.setup, bench.safe_state_seen() ? "from" : "not seen by", bench.safe_state_cycle(), request.setup + 2);
  bench.rst_release();
  bench.run_until([&] { return !bench.functional_in_reset(); }, 10, "the functional release");
  bench.run(50);
  bench.start();
  uint64_t retirements = 0;
  for (int i = 0; i < 300; i++) {
    retirements += bench.value(retired) != 0;
    bench.tick();
  }
  uint32_t status = bench.read(reg(kStatus));
  if (retirements || !bench.top()->safe_state || bench.top()->err_pin || !(status & 0x20) || !(status & 0x2))
    fail("RUN after a functional reset in the safe state: %lu retirements, safe_state %d, err_pin %d, STATUS 0x%02x, "
         "expected the cores held, safe_state high, err_pin low and STATUS with RUN and SAFE_STATE",
         retirements, bench.top()->safe_state, bench.top()->err_pin, status);
}

// A FAULT_ACK that acknowledges in the cycle of a second RECOVERED report, and one a cycle later, while
// the reaction timer of the first rollback runs. Both runs repeat a calibration run cycle for cycle,
// counted from RUN.
void ack_with_recovered(Bench &bench) {
  const uint32_t react = 4000;
  uint64_t second_report = 0;
  for (int offset = -1; offset <= 1; offset++) {
    RollbackRun run(bench);
    if (!run.start(kModeRecover, [&] { bench.write(reg(kReactTimeout), react); })) return;
    compare_safety_outputs(bench);
    uint64_t zero = bench.run_cycle();
    bench.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints");
    if (!run.alarm() || !run.wait_first_retirement()) return;
    uint64_t first_report = run.model().rollbacks().back().first_retire_cycle + 1;

    // the second rollback after the recovery window of the first has closed
    size_t taps = run.watch->taps.size();
    bench.run_until([&] { return run.watch->taps.size() >= taps + 3; }, 20000, "three checkpoints after the resume");
    bench.run(100);
    if (!run.alarm()) return;

    // RECOVERED is reported in the cycle after the first retirement, the ack one cycle after its write
    if (offset >= 0) bench.access(true, reg(kFaultAck), 0, 0xF, zero + second_report - 1 + uint64_t(offset));
    if (!run.wait_first_retirement()) return;
    uint64_t report = run.model().rollbacks().back().first_retire_cycle + 1;
    if (offset < 0) {
      second_report = report - zero;
      note("RECOVERED reported in cycles %lu and %lu", first_report, report);
      if (report >= first_report + react) fail("calibration: the second rollback ends after the first timeout");
      continue;
    }
    if (report != zero + second_report) {
      fail("ack %d: the second RECOVERED report moved to cycle %lu from %lu", offset, report - zero, second_report);
      return;
    }
    bench.run(react + 20);
    uint32_t status = bench.read(reg(kFaultStatus));
    bool restarted = offset == 0;
    if (restarted && (!bench.safe_state_seen() || bench.safe_state_cycle() != report + react + 2 ||
                      !(status & (1u << cw_tlm::kFaultReaction))))
      fail("ack in the cycle of the RECOVERED report %lu: safe_state %s cycle %lu, FAULT_STATUS 0x%05x, expected "
           "REACTION and safe_state in cycle %lu",
           report, bench.safe_state_seen() ? "in" : "not seen by", bench.safe_state_cycle(), status,
           report + react + 2);
    if (!restarted && (bench.safe_state_seen() || (status & (1u << cw_tlm::kFaultReaction))))
      fail("ack one cycle after the RECOVERED report %lu: safe_state %d, FAULT_STATUS 0x%05x, expected the timer "
           "stopped",
           report, bench.safe_state_seen(), status);
  }
}

Register conc_lock_keys_apb_core("conc_lock_keys_apb_core", lock_keys_apb_core);
Register conc_lock_key_locked_write("conc_lock_key_locked_write", lock_key_locked_write);
Register conc_kick_apb_core("conc_kick_apb_core", kick_apb_core);
Register conc_reset_core_register("conc_reset_core_register", reset_core_register);
Register conc_timeout_response("conc_timeout_response", timeout_response);
Register conc_reset_fault_report("conc_reset_fault_report", reset_fault_report);
Register conc_safe_state_commit("conc_safe_state_commit", safe_state_commit);
Register conc_outputs_through_reset("conc_outputs_through_reset", outputs_through_reset);
Register conc_ack_with_recovered("conc_ack_with_recovered", ack_with_recovered, 1000000);

}  // namespace
