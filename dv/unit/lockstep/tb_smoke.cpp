#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vcw_dcls_top.h"
#include "Vcw_dcls_top___024root.h"
#include "verilated.h"

namespace {

// register map and values from the interface specification
constexpr uint32_t kApbItcm = 0x00000;
constexpr uint32_t kApbRegs = 0x20000;
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegCtrl = 0x00C;
constexpr uint32_t kRegStatus = 0x010;
constexpr uint32_t kRegMode = 0x014;
constexpr uint32_t kRegWdgCtrl = 0x030;
constexpr uint32_t kRegWdgMin = 0x034;
constexpr uint32_t kRegWdgMax = 0x038;
constexpr uint32_t kRegFaultStatus = 0x04C;
constexpr uint32_t kRegSelftestStatus = 0x07C;
constexpr uint32_t kRegFaultFirst = 0x054;
constexpr int kFaultAlarm = 2;
constexpr int kFaultRecovered = 3;
constexpr int kFaultAlarmFatal = 14;
constexpr uint32_t kBuildSplit = 1u << 0;
constexpr uint32_t kBuildRollback = 1u << 1;
constexpr uint32_t kIdValue = 0x43570100;
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusSplit = 1u << 2;
constexpr uint32_t kCtrlRun = 1u << 0;
constexpr uint32_t kSelftestBootDone = 1u << 0;
constexpr uint32_t kSelftestFail = 1u << 1;

constexpr uint32_t kOutBase = 0x60000000;
constexpr uint32_t kInAddr = 0x60001000;
constexpr uint64_t kInValue = 0x1122334455667788ull;
constexpr uint32_t kCopyAddr = 0x60000100;
constexpr int kLoopCount = 3;

// a write-data bit of the device lane in the main output copy, counted from the
// low end of {fetch, data, dev, retire, sig, ckpt, status}: status 5, ckpt 66,
// sig 64 and retire 302 bits lie below dev, whose lowest bit is priv
constexpr int kDevWdataBitIndex = 5 + 66 + 64 + 302 + 1 + 9;
constexpr int kDevWdataWord = kDevWdataBitIndex / 32;
constexpr int kDevWdataBit = kDevWdataBitIndex % 32;

int failures = 0;
uint64_t cycle = 0;

// set from the BUILD register: an alarm rolls back instead of entering the safe state
bool rollback_build = false;
bool split_build = false;

void fail(const std::string &what) {
  if (failures < 30) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  failures++;
}

// rv64 encodings
uint32_t enc_i(int32_t imm, int rs1, int funct3, int rd, int opcode) {
  return ((uint32_t)(imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}
uint32_t enc_s(int32_t imm, int rs2, int rs1, int funct3, int opcode) {
  return ((uint32_t)((imm >> 5) & 0x7f) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         ((imm & 0x1f) << 7) | opcode;
}
uint32_t enc_b(int32_t imm, int rs2, int rs1, int funct3) {
  return ((uint32_t)((imm >> 12) & 1) << 31) | (((imm >> 5) & 0x3f) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (((imm >> 1) & 0xf) << 8) | (((imm >> 11) & 1) << 7) | 0x63;
}
uint32_t addi(int rd, int rs1, int32_t imm) { return enc_i(imm, rs1, 0, rd, 0x13); }
uint32_t slli(int rd, int rs1, int shamt) { return enc_i(shamt, rs1, 1, rd, 0x13); }
uint32_t lui(int rd, uint32_t upper) { return (upper << 12) | (rd << 7) | 0x37; }
uint32_t orr(int rd, int rs1, int rs2) { return (rs2 << 20) | (rs1 << 15) | (6 << 12) | (rd << 7) | 0x33; }
uint32_t ld(int rd, int rs1, int32_t imm) { return enc_i(imm, rs1, 3, rd, 0x03); }
uint32_t sd(int rs2, int rs1, int32_t imm) { return enc_s(imm, rs2, rs1, 3, 0x23); }
uint32_t bne(int rs1, int rs2, int32_t offset) { return enc_b(offset, rs2, rs1, 1); }
uint32_t jal(int rd, int32_t offset) {
  return ((uint32_t)((offset >> 20) & 1) << 31) | (((offset >> 1) & 0x3ff) << 21) |
         (((offset >> 11) & 1) << 20) | (((offset >> 12) & 0xff) << 12) | (rd << 7) | 0x6f;
}

std::vector<uint32_t> program() {
  std::vector<uint32_t> code = {
      addi(5, 0, 1),        // t0 = 1
      slli(5, 5, 31),       // t0 = 0x8000_0000
      lui(6, 0x10),         // t1 = 0x1_0000
      orr(5, 5, 6),         // t0 = dtcm base
      lui(7, kOutBase >> 12),  // t2 = output base on axi
      addi(8, 0, 0),        // s0 = 0
      addi(9, 0, kLoopCount),  // s1 = loop count
      // loop: count, store to the dtcm, load back, store to axi
      addi(8, 8, 1),
      sd(8, 5, 0),
      ld(10, 5, 0),
      sd(10, 7, 0),
      addi(7, 7, 8),
      bne(8, 9, -20),
      // one axi load copied to another axi address
      lui(12, kInAddr >> 12),
      ld(11, 12, 0),
      lui(13, kCopyAddr >> 12),
      sd(11, 13, kCopyAddr & 0xfff),
      jal(0, 0),
  };
  return code;
}

struct AxiWrite {
  uint32_t addr;
  int size;
  uint64_t data;
  uint8_t strb;
};

class Bench {
 public:
  Bench() : top_(&context_) {
    top_.clk = 0;
    top_.por_n = 1;
    top_.rst_n = 1;
    top_.eval();
  }

  Vcw_dcls_top &top() { return top_; }
  VerilatedContext &context() { return context_; }

  void tick() {
    drive_axi();
    top_.clk = 0;
    top_.eval();
    sample_axi();
    if (top_.safe_state && !safe_seen_ && !safe_expected) {
      safe_seen_ = true;
      fail("safe state entered");
    }
    top_.clk = 1;
    top_.eval();
    cycle++;
  }

  // apb transfer, setup then access until pready
  uint32_t apb(bool write, uint32_t addr, uint32_t data, bool *slverr = nullptr) {
    top_.apb_psel = 1;
    top_.apb_penable = 0;
    top_.apb_pwrite = write;
    top_.apb_paddr = addr;
    top_.apb_pwdata = data;
    top_.apb_pstrb = write ? 0xf : 0;
    top_.apb_pprot = 0;
    tick();
    top_.apb_penable = 1;
    int wait = 0;
    while (true) {
      top_.clk = 0;
      top_.eval();
      if (top_.apb_pready) break;
      tick();
      if (++wait > 1000) {
        fail("apb transfer never completed");
        break;
      }
    }
    uint32_t rdata = top_.apb_prdata;
    if (slverr) *slverr = top_.apb_pslverr;
    tick();
    top_.apb_psel = 0;
    top_.apb_penable = 0;
    return rdata;
  }

  const std::vector<AxiWrite> &writes() const { return writes_; }
  int reads() const { return reads_; }
  bool write_waiting() const { return !b_queue_.empty(); }
  void set_b_delay(int cycles) { b_delay_ = cycles; }
  void clear_log() {
    writes_.clear();
    reads_ = 0;
  }

 private:
  void drive_axi() {
    top_.axi_awready = 1;
    top_.axi_wready = 1;
    top_.axi_arready = 1;
    top_.axi_bvalid = !b_queue_.empty() && b_queue_.front().second <= cycle;
    top_.axi_bid = b_queue_.empty() ? 0 : b_queue_.front().first;
    top_.axi_bresp = 0;
    top_.axi_rvalid = !r_queue_.empty();
    top_.axi_rid = r_queue_.empty() ? 0 : r_queue_.front().first;
    top_.axi_rdata = r_queue_.empty() ? 0 : r_queue_.front().second;
    top_.axi_rresp = 0;
    top_.axi_rlast = 1;
  }

  void sample_axi() {
    if (top_.axi_bvalid && top_.axi_bready) b_queue_.pop_front();
    if (top_.axi_rvalid && top_.axi_rready) r_queue_.pop_front();
    if (top_.axi_awvalid && top_.axi_awready) aw_queue_.push_back({top_.axi_awaddr, top_.axi_awsize, top_.axi_awid});
    if (top_.axi_wvalid && top_.axi_wready) {
      if (!top_.axi_wlast) fail("wlast low on a single beat");
      w_queue_.push_back({top_.axi_wdata, (uint8_t)top_.axi_wstrb});
    }
    while (!aw_queue_.empty() && !w_queue_.empty()) {
      Address aw = aw_queue_.front();
      aw_queue_.pop_front();
      auto w = w_queue_.front();
      w_queue_.pop_front();
      if (top_.axi_awlen != 0 || top_.axi_awburst != 1) fail("aw not a single incr beat");
      writes_.push_back({aw.addr, aw.size, w.first, w.second});
      b_queue_.push_back({aw.id, cycle + b_delay_});
    }
    if (top_.axi_arvalid && top_.axi_arready) {
      reads_++;
      if (top_.axi_araddr != kInAddr || top_.axi_arsize != 3) fail("unexpected axi read");
      r_queue_.push_back({top_.axi_arid, kInValue});
    }
    // the interconnect is drained together with the island's reset
    if (!top_.por_n || !top_.rst_n) {
      aw_queue_.clear();
      w_queue_.clear();
      b_queue_.clear();
      r_queue_.clear();
    }
  }

  struct Address {
    uint32_t addr;
    int size;
    uint32_t id;
  };

  VerilatedContext context_;
  Vcw_dcls_top top_;
  std::deque<Address> aw_queue_;
  std::deque<std::pair<uint64_t, uint8_t>> w_queue_;
  std::deque<std::pair<uint32_t, uint64_t>> b_queue_;
  std::deque<std::pair<uint32_t, uint64_t>> r_queue_;
  std::vector<AxiWrite> writes_;
  int reads_ = 0;
  int b_delay_ = 0;
  bool safe_seen_ = false;

 public:
  bool safe_expected = false;
  void rearm_safe_check() {
    safe_seen_ = false;
    safe_expected = false;
  }
};

// the device writes of one run of the program, in order
std::vector<AxiWrite> program_writes() {
  std::vector<AxiWrite> expected;
  for (int i = 0; i < kLoopCount; i++) expected.push_back({kOutBase + 8u * i, 3, (uint64_t)(i + 1), 0xff});
  expected.push_back({kCopyAddr, 3, kInValue, 0xff});
  return expected;
}

// every write seen so far must be the next one the program makes, so a flipped or repeated
// store shows as a mismatch
void check_write_prefix(Bench &bench, const std::string &label) {
  std::vector<AxiWrite> expected = program_writes();
  if (bench.writes().size() > expected.size()) fail("more axi writes than the program makes, " + label);
  for (size_t i = 0; i < expected.size() && i < bench.writes().size(); i++) {
    const AxiWrite &got = bench.writes()[i];
    const AxiWrite &want = expected[i];
    if (got.addr != want.addr || got.size != want.size || got.data != want.data || got.strb != want.strb) {
      char text[200];
      std::snprintf(text, sizeof text, "write %zu: addr %08x size %d data %016llx strb %02x, %s", i, got.addr,
                    got.size, (unsigned long long)got.data, got.strb, label.c_str());
      fail(text);
    }
  }
}

void run_program(Bench &bench, const char *label) {
  bench.clear_log();
  bench.apb(true, kApbRegs + kRegCtrl, kCtrlRun);
  uint64_t run_cycle = cycle;
  size_t expected_writes = kLoopCount + 1;
  while (cycle - run_cycle < 20000 && bench.writes().size() < expected_writes) bench.tick();
  for (int i = 0; i < 200; i++) bench.tick();
  std::printf("%s: %zu axi writes, %d axi reads, %llu cycles\n", label, bench.writes().size(), bench.reads(),
              (unsigned long long)(cycle - run_cycle));

  // expected traffic from the program itself
  if (bench.writes().size() != program_writes().size())
    fail("axi write count " + std::to_string(bench.writes().size()));
  check_write_prefix(bench, label);
  if (bench.reads() != 1) fail("axi read count " + std::to_string(bench.reads()));
}

// rst_n alone for some cycles; an apb access is started in the first cycle after it
void functional_reset(Bench &bench, int cycles, const char *label) {
  auto &top = bench.top();
  top.rst_n = 0;
  for (int i = 0; i < 4; i++) bench.tick();
  bool slverr = false;
  bench.apb(false, kApbRegs + kRegFaultStatus, 0, &slverr);
  if (slverr) fail(std::string("FAULT_STATUS refused in functional reset, ") + label);
  bench.apb(false, kApbRegs + kRegCtrl, 0, &slverr);
  if (!slverr) fail(std::string("CTRL answered in functional reset, ") + label);
  bench.apb(false, kApbItcm, 0, &slverr);
  if (!slverr) fail(std::string("window answered in functional reset, ") + label);
  for (int i = 0; i < cycles; i++) bench.tick();
  top.rst_n = 1;
  uint32_t faults = bench.apb(false, kApbRegs + kRegFaultStatus, 0, &slverr);
  if (slverr || faults != 0) fail(std::string("first access after rst_n failed, ") + label);
  for (int i = 0; i < 8; i++) bench.tick();
  uint32_t status = bench.apb(false, kApbRegs + kRegStatus, 0, &slverr);
  if (slverr || !(status & kStatusInitDone)) fail(std::string("tcm not ready after rst_n, ") + label);
  if (bench.apb(false, kApbRegs + kRegCtrl, 0) & kCtrlRun) fail("run bit survived rst_n");
}

// the first device store of a new run is presented in cycle t; one write-data bit
// of the main output copy is flipped as it enters the second skew stage in t+1,
// so the comparator sees it in t+2. The alarm must follow in t+4 and the gate must drop
// the store. Without the rollback path the safe state follows in t+5 and nothing reaches
// axi. With it the island rolls back, the store is made again from the checkpoint before it,
// and the program completes with exactly its own writes.
void inject_alarm(Bench &bench, const std::string &label = "alarm run", std::function<void(bool)> force = nullptr,
                  bool expect_safe = true) {
  auto &top = bench.top();
  auto *root = top.rootp;
  expect_safe = expect_safe && !rollback_build;
  functional_reset(bench, 4, "before the alarm run");
  if (force) force(true);
  bench.clear_log();
  bench.apb(true, kApbRegs + kRegCtrl, kCtrlRun);
  uint64_t start = cycle;
  top.clk = 0;
  top.eval();
  while (!root->cw_dcls_top__DOT__main_dev_req_valid && cycle - start < 5000) {
    bench.tick();
    top.clk = 0;
    top.eval();
  }
  if (!root->cw_dcls_top__DOT__main_dev_req_valid) {
    fail("no device request in the alarm run");
    return;
  }
  uint64_t drive = cycle;
  bench.tick();

  // the flip breaks the skew's own delay rule on purpose. A stuck compare net is a fault of its
  // own, so with the rollback path it may end in an escalation instead of a rollback.
  bench.context().assertOn(false);
  bench.safe_expected = !rollback_build || force != nullptr;
  root->cw_dcls_top__DOT__u_pair__DOT__u_skew__DOT__u_main_skew__DOT__g_stage__BRA__0__KET____DOT__skew_stage_q[kDevWdataWord] ^=
      1u << kDevWdataBit;
  uint64_t alarm_cycle = 0, safe_cycle = 0;
  int run_cycles = rollback_build ? 3000 : 400;
  for (int i = 0; i < run_cycles; i++) {
    top.clk = 0;
    top.eval();
    if (root->cw_dcls_top__DOT__cmp_alarm && !alarm_cycle) alarm_cycle = cycle;
    if (top.safe_state && !safe_cycle) safe_cycle = cycle;
    bench.tick();
    // a forced net breaks the invariants of the checkers for the rest of the run
    if (i == 4 && !force) bench.context().assertOn(true);
  }
  if (force) force(false);
  if (rollback_build)
    check_write_prefix(bench, label);
  else if (!bench.writes().empty() || bench.reads() != 0)
    fail("an uncompared device access reached axi, " + label);
  if (expect_safe && safe_cycle != drive + 5) fail("safe state not in the cycle after the alarm, " + label);
  if (force) {
    std::string safe = safe_cycle ? std::to_string(safe_cycle - drive) + " cycles after the drive" : "not entered";
    std::printf("%s: safe state %s, %zu axi writes\n", label.c_str(), safe.c_str(), bench.writes().size());
    return;
  }
  if (alarm_cycle != drive + 4) fail("alarm not exactly 4 cycles after the drive, " + label);
  uint32_t faults = bench.apb(false, kApbRegs + kRegFaultStatus, 0);
  uint32_t first = bench.apb(false, kApbRegs + kRegFaultFirst, 0);
  if (rollback_build) {
    uint32_t expected = (1u << kFaultAlarm) | (1u << kFaultRecovered);
    if (faults != expected) fail("FAULT_STATUS after the rollback reads " + std::to_string(faults) + ", " + label);
    if (first != 0) fail("FAULT_FIRST after the rollback reads " + std::to_string(first) + ", " + label);
    if (bench.writes().size() != program_writes().size())
      fail("axi write count " + std::to_string(bench.writes().size()) + " after the rollback, " + label);
    if (bench.reads() != 1) fail("axi read count " + std::to_string(bench.reads()) + " after the rollback, " + label);
  } else {
    uint32_t expected = (1u << kFaultAlarm) | (1u << kFaultAlarmFatal);
    if (faults != expected) fail("FAULT_STATUS after the alarm reads " + std::to_string(faults) + ", " + label);
    if (first != (1u << kFaultAlarmFatal)) fail("FAULT_FIRST after the alarm reads " + std::to_string(first));
  }
  std::printf("%s: alarm %llu cycles after the drive, safe state %s, %zu axi writes, FAULT_STATUS 0x%05x\n",
              label.c_str(), (unsigned long long)(alarm_cycle - drive),
              safe_cycle ? std::to_string(safe_cycle - drive).c_str() : "none", bench.writes().size(), faults);
}

// power-on reset, tcm initialization and the program loaded through the window
void power_on(Bench &bench) {
  auto &top = bench.top();
  bench.context().assertOn(true);
  bench.rearm_safe_check();
  top.por_n = 0;
  top.rst_n = 0;
  for (int i = 0; i < 8; i++) bench.tick();
  top.por_n = 1;
  top.rst_n = 1;
  for (int i = 0; i < 4; i++) bench.tick();
  uint32_t status = 0;
  for (int i = 0; i < 400; i++) {
    status = bench.apb(false, kApbRegs + kRegStatus, 0);
    if (status & kStatusInitDone) break;
    for (int j = 0; j < 16; j++) bench.tick();
  }
  if (!(status & kStatusInitDone)) fail("tcm initialization never finished");
  std::vector<uint32_t> code = program();
  for (size_t i = 0; i < code.size(); i++) bench.apb(true, kApbItcm + 4 * i, code[i]);
}

// a stuck net between the rails and the gate must not let the flipped store out
void stuck_compare_nets(Bench &bench) {
  auto *root = bench.top().rootp;
  struct Stuck {
    const char *name;
    std::function<void(bool)> force;
    bool expect_safe;
  };
  std::vector<Stuck> nets = {
      {"cmp_alarm stuck low",
       [root](bool on) {
         root->cw_dcls_top__DOT__cmp_alarm__VforceEn = on;
         root->cw_dcls_top__DOT__cmp_alarm__VforceVal = 0;
       },
       false},
      {"cmp_pass_commit stuck high",
       [root](bool on) {
         root->cw_dcls_top__DOT__u_pair__DOT__cmp_pass_commit__VforceEn = on;
         root->cw_dcls_top__DOT__u_pair__DOT__cmp_pass_commit__VforceVal = 1;
       },
       true},
      {"cmp_pass_drop stuck high",
       [root](bool on) {
         root->cw_dcls_top__DOT__u_pair__DOT__cmp_pass_drop__VforceEn = on;
         root->cw_dcls_top__DOT__u_pair__DOT__cmp_pass_drop__VforceVal = 1;
       },
       true},
  };
  for (const Stuck &net : nets) {
    power_on(bench);
    inject_alarm(bench, net.name, net.force, net.expect_safe);
  }
}

// a watchdog expiry around the first device access: from the first cycle of the safe state the
// core is halted, and from the next cycle on no request leaves the gate or the axi master
void watchdog_safe_state(Bench &bench) {
  auto &top = bench.top();
  auto *root = top.rootp;

  // the first request of a clean run sets the sweep
  power_on(bench);
  bench.apb(true, kApbRegs + kRegCtrl, kCtrlRun);
  uint64_t run = cycle;
  while (!top.axi_awvalid && cycle - run < 5000) bench.tick();
  uint64_t first = cycle - run;

  int checked = 0;
  for (uint64_t max = first > 12 ? first - 12 : 1; max <= first + 2; max++) {
    power_on(bench);
    bench.safe_expected = true;
    bench.apb(true, kApbRegs + kRegWdgMin, 0);
    bench.apb(true, kApbRegs + kRegWdgMax, (uint32_t)max);
    bench.apb(true, kApbRegs + kRegWdgCtrl, 1);
    bench.apb(true, kApbRegs + kRegCtrl, kCtrlRun);
    uint64_t safe_cycle = 0;
    bool before[4] = {};
    bool running = false;
    bool issued = false;
    for (int i = 0; i < 400; i++) {
      top.clk = 0;
      top.eval();
      bool now[4] = {(bool)root->cw_dcls_top__DOT__u_bus__DOT__gate_mst_req_valid,
                     (bool)root->cw_dcls_top__DOT__u_bus__DOT__gate_reg_req_valid, (bool)top.axi_awvalid,
                     (bool)top.axi_arvalid};
      if (top.safe_state && !safe_cycle) safe_cycle = cycle;
      if (safe_cycle && !root->cw_dcls_top__DOT__main_ctl_halt && !running) {
        fail("core not halted in the safe state, watchdog max " + std::to_string(max));
        running = true;
      }
      for (int k = 0; k < 4; k++) {
        if (safe_cycle && cycle > safe_cycle && now[k] && !before[k] && !issued) {
          fail("request issued " + std::to_string(cycle - safe_cycle) + " cycles into the safe state, watchdog max " +
               std::to_string(max));
          issued = true;
        }
        before[k] = now[k];
      }
      bench.tick();
    }
    if (!safe_cycle) fail("watchdog never expired, max " + std::to_string(max));
    checked++;
  }
  std::printf("watchdog: first write request %llu cycles after run, %d expiry points\n", (unsigned long long)first,
              checked);
}

// with split mode built, MODE.SPLIT takes effect at RUN and the comparators stay quiet; the
// build without it reads MODE as 0 and stays in lockstep
void split_mode(Bench &bench) {
  power_on(bench);
  bool slverr = false;
  bench.apb(true, kApbRegs + kRegMode, 1, &slverr);
  uint32_t mode = bench.apb(false, kApbRegs + kRegMode, 0);
  uint32_t status = bench.apb(false, kApbRegs + kRegStatus, 0);
  std::printf("split: MODE write %s, MODE reads %u, STATUS.SPLIT reads %u\n", slverr ? "refused" : "taken", mode,
              (status & kStatusSplit) ? 1u : 0u);
  if (!split_build) {
    if (mode != 0) fail("MODE reads " + std::to_string(mode) + " in the build without split mode");
    run_program(bench, "run with MODE.SPLIT written");
    inject_alarm(bench, "alarm with MODE.SPLIT written");
    return;
  }
  if (mode != 1 || !(status & kStatusSplit)) fail("MODE.SPLIT not taken in a build with split mode");
  run_program(bench, "core 0 run in split mode");
  uint32_t faults = bench.apb(false, kApbRegs + kRegFaultStatus, 0);
  if (faults & (1u << kFaultAlarm)) fail("alarm raised in split mode, FAULT_STATUS " + std::to_string(faults));
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t expected_build = 0x7;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+build=", 0) == 0) expected_build = std::strtoul(argv[i] + 7, nullptr, 0);

  Bench bench;
  auto &top = bench.top();

  // power-on reset
  top.por_n = 0;
  top.rst_n = 0;
  for (int i = 0; i < 8; i++) bench.tick();
  top.por_n = 1;
  top.rst_n = 1;
  for (int i = 0; i < 4; i++) bench.tick();

  // tcm initialization
  uint32_t status = 0;
  for (int i = 0; i < 400; i++) {
    status = bench.apb(false, kApbRegs + kRegStatus, 0);
    if (status & kStatusInitDone) break;
    for (int j = 0; j < 16; j++) bench.tick();
  }
  if (!(status & kStatusInitDone)) fail("tcm initialization never finished");
  std::printf("init done at cycle %llu\n", (unsigned long long)cycle);

  uint32_t id = bench.apb(false, kApbRegs + kRegId, 0);
  uint32_t build = bench.apb(false, kApbRegs + kRegBuild, 0);
  if (id != kIdValue) fail("ID reads " + std::to_string(id));
  if (build != expected_build) fail("BUILD reads " + std::to_string(build));
  rollback_build = (expected_build & kBuildRollback) != 0;
  split_build = (expected_build & kBuildSplit) != 0;

  uint32_t selftest = bench.apb(false, kApbRegs + kRegSelftestStatus, 0);
  if (!(selftest & kSelftestBootDone) || (selftest & kSelftestFail)) fail("boot self-test not passed");

  // program through the window, read back
  std::vector<uint32_t> code = program();
  for (size_t i = 0; i < code.size(); i++) {
    bool slverr = false;
    bench.apb(true, kApbItcm + 4 * i, code[i], &slverr);
    if (slverr) fail("window write refused");
  }
  for (size_t i = 0; i < code.size(); i++) {
    uint32_t word = bench.apb(false, kApbItcm + 4 * i, 0);
    if (word != code[i]) fail("window read back differs at word " + std::to_string(i));
  }

  // run and check the traffic the program must produce
  run_program(bench, "first run");
  uint32_t faults = bench.apb(false, kApbRegs + kRegFaultStatus, 0);
  if (faults != 0) fail("FAULT_STATUS reads " + std::to_string(faults));

  // functional reset alone: power-on registers answer, functional ones refuse
  functional_reset(bench, 6, "idle");
  if (bench.apb(false, kApbItcm + 4, 0) != code[1]) fail("itcm lost its contents over rst_n");

  // functional reset while a write waits for its response, then a clean run
  bench.set_b_delay(60);
  bench.clear_log();
  bench.apb(true, kApbRegs + kRegCtrl, kCtrlRun);
  uint64_t start = cycle;
  while (!bench.write_waiting() && cycle - start < 5000) bench.tick();
  if (!bench.write_waiting()) fail("no axi write in flight for the reset");
  for (int i = 0; i < 10; i++) bench.tick();
  functional_reset(bench, 6, "axi write in flight");
  bench.set_b_delay(0);
  run_program(bench, "run after reset");
  faults = bench.apb(false, kApbRegs + kRegFaultStatus, 0);
  if (faults != 0) fail("FAULT_STATUS reads " + std::to_string(faults) + " after the resets");

  // alarm while the first device store waits at the gate
  inject_alarm(bench);

  // later checks start from their own power-on reset
  stuck_compare_nets(bench);
  watchdog_safe_state(bench);
  split_mode(bench);
  std::printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
