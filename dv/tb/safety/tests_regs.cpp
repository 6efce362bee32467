#include <algorithm>

#include "recovery_watch.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);

namespace {

void reset_values(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  uint64_t zero = bench.functional_release_cycle();

  // no run before the TCMs are initialized
  bench.check_write(reg(kCtrl), 1, "CTRL.RUN before INIT_DONE");
  bench.check_read(kApbDtcm + 0x100, "window before INIT_DONE", false);

  // boot self-test busy until cycle 58
  auto busy = bench.burst({{false, reg(kStatus), 0, 0xF}, {false, reg(kStatus), 0, 0xF}}, zero + 56);
  if (busy[0].data != 0x40 || busy[1].data != 0)
    fail("STATUS in cycles 56 and 58 is 0x%08x and 0x%08x, expected 0x40 and 0 (SELFTEST_BUSY clears in cycle 58)",
         busy[0].data, busy[1].data);
  Bench::Result selftest = bench.access(false, reg(kSelftestStatus), 0, 0xF, zero + 61);
  if (selftest.data != 0x00010009)
    fail("SELFTEST_STATUS after the boot round is 0x%08x, expected 0x00010009", selftest.data);

  // reset value of every register
  for (const RegisterInfo &info : register_table()) {
    if (info.offset == kSelftestStatus) continue;
    bench.check_read(reg(info.offset), info.name);
  }

  // init done exactly in cycle 2,049
  auto init = bench.burst({{false, reg(kStatus), 0, 0xF}, {false, reg(kStatus), 0, 0xF}}, zero + 2047);
  if ((init[0].data & 1) || !(init[1].data & 1))
    fail("STATUS in cycles 2047 and 2049 is 0x%08x and 0x%08x, INIT_DONE expected from cycle 2049", init[0].data,
         init[1].data);
  bench.check_read(reg(kStatus), "STATUS after init");
}

// the comparator status copy while the boot self-test is pending
void selftest_pending(Bench &bench) {
  bench.power_on();
  uint64_t zero = bench.functional_release_cycle();
  for (uint64_t cycle : {zero + 3, zero + 20, zero + 54}) {
    // the next lane and side fields (bits 11:8) advance with every boot step
    Bench::Result status = bench.access(false, reg(kSelftestStatus), 0, 0xF, cycle);
    if ((status.data & ~0xF00u) != 0x4)
      fail("SELFTEST_STATUS in cycle %lu of the boot self-test is 0x%08x, expected 0x00000004 outside bits 11:8",
           cycle - zero, status.data);
  }
  bench.run(10);
  bench.rst_assert();
  bench.run(8);
  Bench::Result status = bench.access(false, reg(kSelftestStatus));
  if (status.data != 0x4) fail("SELFTEST_STATUS during a functional reset is 0x%08x, expected 0x00000004", status.data);
}

void access_types(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  bench.wait_init();

  static const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x00000200u};
  for (const RegisterInfo &info : register_table()) {
    if (info.offset == kLock || info.offset == kSafeReq || info.offset == kWdgKick) continue;
    for (uint32_t pattern : patterns) {
      uint32_t data = info.offset == kCtrl ? (pattern & ~1u) : pattern;
      bench.check_write(reg(info.offset), data, info.name);
      bench.check_read(reg(info.offset), info.name);
    }
    if (info.access == kRW) bench.check_write(reg(info.offset), info.reset, info.name);
  }

  // write-only and keyed registers
  bench.check_write(reg(kWdgKick), 0x12345678, "WDG_KICK");
  bench.check_write(reg(kSafeReq), 0x12345678, "SAFE_REQ other value");
  bench.check_write(reg(kLock), 0x12345678, "LOCK other value");
  bench.check_read(reg(kWdgKick), "WDG_KICK");
  bench.check_read(reg(kSafeReq), "SAFE_REQ");
  bench.check_read(reg(kFaultAck), "FAULT_ACK");
  bench.check_read(reg(kLock), "LOCK");

  // range checks at both edges
  const std::pair<uint32_t, uint32_t> ranges[] = {{kCkptInterval, 255},  {kCkptInterval, 256}, {kCkptInterval, 4096},
                                                   {kCkptInterval, 4097}, {kBusTimeout, 15},    {kBusTimeout, 16},
                                                   {kBusTimeout, 0},      {kBusTimeout, 0x10000}};
  for (const auto &range : ranges) {
    bench.check_write(reg(range.first), range.second, "range check");
    bench.check_read(reg(range.first), "range check");
  }

  // strobes, alignment and unmapped space
  bench.check_write(reg(kScrubInterval), 0x77, "SCRUB_INTERVAL strobe 0x3", 0x3);
  bench.check_write(reg(kScrubInterval), 0x77, "SCRUB_INTERVAL strobe 0", 0x0);
  bench.check_read(reg(kScrubInterval), "SCRUB_INTERVAL after partial strobes");
  const uint32_t unmapped[] = {kApbRegs + 0x02E, kApbRegs + 0x02D, kApbRegs + 0x09C, kApbRegs + 0x100,
                               kApbRegs + 0xFFC, 0x21000,          0x2FFFC,          0x3FFFC};
  for (uint32_t addr : unmapped) {
    bench.check_read(addr, "unmapped read");
    bench.check_write(addr, 0x1, "unmapped write");
  }
  bench.check_read(reg(kScrubInterval), "SCRUB_INTERVAL after unmapped writes");

  // MODE while RUN is clear, then RUN set
  bench.check_write(reg(kMode), 1, "MODE before RUN");
  bench.check_read(reg(kMode), "MODE before RUN");
  bench.check_write(reg(kMode), 0, "MODE before RUN");
  bench.load(program());
  bench.set_word(program(), "mode", kModeIdle);
  bench.start();
  bench.run(20);
  bench.check_write(reg(kMode), 1, "MODE while RUN");
  bench.check_read(reg(kMode), "MODE while RUN");
  bench.check_write(reg(kCtrl), 0, "CTRL write of RUN 0");
  bench.check_read(reg(kCtrl), "CTRL after RUN 0 write");
  bench.check_read(reg(kStatus), "STATUS while running");
}

void lock_sequence(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  bench.wait_init();

  // broken sequences
  bench.check_write(reg(kLock), kLockKey1, "LOCK key 1");
  bench.check_write(reg(kScrubInterval), 5, "write between the keys");
  bench.check_write(reg(kLock), kLockKey2, "LOCK key 2");
  bench.check_read(reg(kLock), "LOCK after an interrupted sequence");
  bench.check_write(reg(kLock), kLockKey1, "LOCK key 1");
  bench.check_write(reg(kId), 0, "failing write between the keys");
  bench.check_write(reg(kLock), kLockKey2, "LOCK key 2");
  bench.check_read(reg(kLock), "LOCK after a failing write between the keys");
  bench.check_write(reg(kLock), kLockKey2, "LOCK key 2 alone");
  bench.check_read(reg(kLock), "LOCK after key 2 alone");

  // give every locked register a value, then lock with a read between the keys
  for (const RegisterInfo &info : register_table())
    if (info.locked && info.offset != kCkptInterval && info.offset != kBusTimeout && info.offset != kWdgCtrl &&
        info.offset != kSelftestPeriod)
      bench.check_write(reg(info.offset), 0x2, info.name);
  bench.check_write(reg(kLock), kLockKey1, "LOCK key 1");
  bench.check_read(reg(kStatus), "read between the keys");
  bench.check_write(reg(kLock), kLockKey2, "LOCK key 2");
  bench.check_read(reg(kLock), "LOCK after the sequence");
  bench.check_read(reg(kStatus), "STATUS.LOCKED");
  if (!(bench.read(reg(kLock)) & 1)) fail("LOCK.LOCKED not set by the key sequence");

  for (const RegisterInfo &info : register_table()) {
    if (!info.locked) continue;
    bench.check_write(reg(info.offset), 0x300, info.name);
    bench.check_read(reg(info.offset), info.name);
  }
  bench.check_write(reg(kLock), 0, "LOCK clear attempt");
  bench.check_read(reg(kLock), "LOCK after clear attempt");
  bench.check_write(reg(kScrubInterval), 0x99, "unlocked register while locked");
  bench.check_read(reg(kScrubInterval), "unlocked register while locked");
  bench.check_write(reg(kCtrl), 2, "CTRL while locked");
  bench.check_read(reg(kCtrl), "CTRL while locked");
}

// APB write in the cycle in which a core store or load reaches the register block
void core_same_cycle(Bench &bench) {
  const Probe *valid = bench.core_signal(0, "dev_req_valid");
  const Probe *write = bench.core_signal(0, "dev_req_write");
  const Probe *address = bench.core_signal(0, "dev_req_addr");
  if (!valid || !write || !address) return;
  std::unique_ptr<RecoveryWatch> watch;
  if (bench.model().recovery()) watch.reset(new RecoveryWatch(bench));

  struct Case {
    int access;      // 0 the core store, 1 the first core load, 2 the second core load
    int offset;      // APB setup relative to the cycle the main core presents the access
    uint32_t final;  // SCRUB_INTERVAL at the end
    uint32_t first, second;
  };

  // The offsets below are for a commit in t+4 and move with a later one.
  const Case cases[] = {
      {0, 4, 0x1234, 0x1234, 0x1234}, {0, 5, 0x1234, 0x1234, 0x1234}, {0, 6, 0x0777, 0x0777, 0x0777},
      {2, 5, 0x0777, 0x1234, 0x0777}, {2, 6, 0x0777, 0x1234, 0x1234},
  };

  // the accesses are told by address and direction, and each one's presentation
  const uint64_t target = kRegsBase + kScrubInterval;
  auto boot_and_find = [&](int wanted) -> uint64_t {
    bench.axi().clear_end();
    bench.power_on();
    boot_program(bench, kModeRegister);
    int loads = 0;
    bool last = false;
    uint64_t presented = 0;
    bench.run_until(
        [&] {
          bool now = bench.value(valid) != 0;
          if (now && !last && bench.value(address) == target) {
            int access = bench.value(write) ? 0 : ++loads;
            if (access == wanted) presented = bench.cycle();
          }
          last = now;
          return presented != 0;
        },
        20000, "the core register access");
    return presented;
  };

  // A checkpoint that awaits validation near the access moves its commit with the program's layout,
  // so a fault-free pass takes each commit cycle from the model.
  uint64_t delay[3] = {4, 4, 4};
  for (int access = 0; access < 3 && watch; access++) {
    uint64_t presented = boot_and_find(access);
    if (!presented) return;
    cw_tlm::Recovery *model = bench.model().recovery();
    bench.run_until([&] { return model->commit_cycle() >= presented; }, 200, "the commit of the register access");
    delay[access] = model->commit_cycle() - presented;
    if (delay[access] < 4) fail("access %d: the model commits it %lu cycles after its presentation", access,
                                delay[access]);
  }
  note("register accesses committed %lu, %lu and %lu cycles after their presentation", delay[0], delay[1], delay[2]);

  for (const Case &test : cases) {
    uint64_t presented = boot_and_find(test.access);
    if (!presented) return;
    uint64_t commit = presented + delay[test.access];
    Bench::Result apb = bench.access(true, reg(kScrubInterval), 0x0777, 0xF, commit + test.offset - 4);
    if (apb.error) fail("APB write to SCRUB_INTERVAL answered PSLVERR");
    bench.run_until([&] { return bench.axi().end_seen(); }, 20000, "end of the register program");
    uint32_t final = bench.read(reg(kScrubInterval));
    uint32_t first = read_dtcm(bench, "result", 0), second = read_dtcm(bench, "result", 2);
    if (final != test.final || first != test.first || second != test.second)
      fail("access %d, APB write at t+%d with the commit in cycle t+%lu: SCRUB_INTERVAL 0x%x, core reads 0x%x 0x%x "
           "(%u traps, cause %u), expected 0x%x, 0x%x 0x%x",
           test.access, test.offset, delay[test.access], final, first, second, read_dtcm(bench, "trap_count"),
           read_dtcm(bench, "trap_cause"), test.final, test.first, test.second);
  }
  if (watch) watch->finish("register access");
}

// a W1C write in the cycle of a new bus timeout report
void fault_clear_race(Bench &bench) {
  const uint32_t timeout = 40;
  bench.power_on();
  boot_program(bench, kModeSlowLoads, [&] { bench.write(reg(kBusTimeout), timeout); });

  for (int access = 0; access < 2; access++) {
    uint64_t issued = 0;
    bench.run_until(
        [&] {
          if (bench.top()->axi_arvalid && !issued) issued = bench.cycle();
          return issued != 0;
        },
        20000, "the slow device read");
    if (!issued) return;
    uint64_t report = issued + timeout;

    // the report is made in cycle a + BUS_TIMEOUT and sets the bit in the next cycle
    uint64_t clear_at = access == 0 ? report : report + 1;
    bench.access(true, reg(kFaultStatus), 1u << cw_tlm::kFaultBusTimeout, 0xF, clear_at);
    bench.run(4);
    bool set = bench.read(reg(kFaultStatus)) & (1u << cw_tlm::kFaultBusTimeout);
    if (access == 0 && !set) fail("W1C in the cycle of the timeout report cleared FAULT_STATUS.BUS_TIMEOUT");
    if (access == 1 && set) fail("W1C one cycle after the timeout report left FAULT_STATUS.BUS_TIMEOUT set");
    if (bench.read(reg(kBusErrAddr)) != kSlowBase + 8 * access)
      fail("BUS_ERR_ADDR is 0x%08x, expected 0x%08x", bench.read(reg(kBusErrAddr)), kSlowBase + 8 * access);
    bench.write(reg(kFaultStatus), 1u << cw_tlm::kFaultBusTimeout);
  }
  bench.run_until([&] { return bench.axi().end_seen(); }, 40000, "end of the slow load program");
  if (read_dtcm(bench, "trap_count") != 2) fail("%u access faults, expected 2", read_dtcm(bench, "trap_count"));
  if (read_dtcm(bench, "trap_cause") != 5) fail("access fault cause %u, expected 5", read_dtcm(bench, "trap_cause"));
}

// the key write to SAFE_REQ while a program runs
void safe_request(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  if (!boot_program(bench, kModeTraffic, [&] { bench.set_word(program(), "iterations", 1000000); })) return;
  bench.run(2000);
  bench.check_write(reg(kSafeReq), 0x12345678, "SAFE_REQ other value");
  bench.run(10);
  if (bench.safe_state_seen()) {
    fail("safe_state in cycle %lu after a SAFE_REQ write without the key", bench.safe_state_cycle());
    return;
  }
  bench.check_write(reg(kSafeReq), kSafeReqKey, "SAFE_REQ key");
  bench.run(20);
  if (!bench.safe_state_seen()) {
    fail("no safe_state after the SAFE_REQ key");
    return;
  }
  if (bench.safe_state_cycle() != bench.model().safe_state_cycle())
    fail("safe_state in cycle %lu, the model expects %lu", bench.safe_state_cycle(), bench.model().safe_state_cycle());
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after SAFE_REQ");
  bench.check_read(reg(kFaultFirst), "FAULT_FIRST after SAFE_REQ");
  bench.check_read(reg(kStatus), "STATUS after SAFE_REQ");
  if (bench.read(reg(kFaultFirst)) != (1u << cw_tlm::kFaultSafeReq))
    fail("FAULT_FIRST 0x%05x, expected SAFE_REQ alone", bench.read(reg(kFaultFirst)));
  if (bench.axi_valid_rises_after(bench.safe_state_cycle() + 10)) fail("AXI request after the safe state");
}

Register reg_reset_values("reg_reset_values", reset_values);
Register reg_selftest_pending("reg_selftest_pending", selftest_pending);
Register reg_access_types("reg_access_types", access_types);
Register reg_lock("reg_lock", lock_sequence);
Register reg_core_same_cycle("reg_core_same_cycle", core_same_cycle);
Register reg_fault_clear_race("reg_fault_clear_race", fault_clear_race);
Register reg_safe_request("reg_safe_request", safe_request, 400000);

}  // namespace
