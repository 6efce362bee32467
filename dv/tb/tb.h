#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcw_dcls_top.h"
#include "verilated.h"
#include "vpi_user.h"

// island and testbench address map
constexpr uint32_t kItcmBase = 0x80000000u;
constexpr uint32_t kDtcmBase = 0x80010000u;
constexpr uint32_t kRegsBase = 0x80020000u;
constexpr uint32_t kTcmBytes = 0x10000u;
constexpr uint32_t kDebugAddrReset = 0x80000800u;

constexpr uint32_t kApbItcm = 0x00000u;
constexpr uint32_t kApbDtcm = 0x10000u;
constexpr uint32_t kApbRegs = 0x20000u;

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegCtrl = 0x00C;
constexpr uint32_t kRegStatus = 0x010;
constexpr uint32_t kRegBootAddr = 0x018;
constexpr uint32_t kRegDebugAddr = 0x020;
constexpr uint32_t kRegCkptInterval = 0x024;
constexpr uint32_t kRegBusTimeout = 0x028;
constexpr uint32_t kRegFaultStatus = 0x04C;
constexpr uint32_t kRegFaultAck = 0x050;
constexpr uint32_t kRegFaultFirst = 0x054;
constexpr uint32_t kRegAlarmCount = 0x058;
constexpr uint32_t kRegRollbackCount = 0x05C;
constexpr uint32_t kRegLastRecovery = 0x078;
constexpr uint32_t kRegCkptCount = 0x06C;
constexpr uint32_t kRegEccInject = 0x084;
constexpr uint32_t kRegCkptHold = 0x070;
constexpr uint32_t kRegRunCycles = 0x074;
constexpr uint32_t kRegSelftestStatus = 0x07C;

constexpr uint32_t kRegMode = 0x014;
constexpr uint32_t kRegForwardStatus = 0x08C;
constexpr uint32_t kRegForwardCount = 0x090;  // main, checker and third core at 0x090, 0x094 and 0x098

constexpr int kStatusInitDone = 0;
constexpr int kStatusRollback = 3;
constexpr int kStatusReplay = 4;
constexpr int kStatusTriple = 8;
constexpr int kStatusForward = 9;
constexpr int kBuildRollback = 1;
constexpr int kBuildTriple = 3;
constexpr uint32_t kModeTriple = 2;

constexpr int kFaultAlarm = 2;
constexpr int kFaultRecovered = 3;
constexpr int kFaultEscalated = 4;
constexpr int kFaultCmpPair = 5;
constexpr int kFaultSelftest = 6;
constexpr int kFaultBusTimeout = 11;
constexpr int kFaultBusError = 12;
constexpr int kFaultAlarmFatal = 14;
constexpr int kFaultRbWindow = 16;
constexpr int kFaultRbLimit = 17;
constexpr int kFaultRbMismatch = 18;
constexpr int kFaultAlarmThird = 19;
constexpr int kFaultForward = 20;
// escalation, comparator, self-test, tcm and log uncorrectable, watchdog, reaction, interrupted rollback,
// alarm without rollback path, software request and the three rollback failure causes
constexpr uint32_t kFatalFaults = 0x0007E7F0u;

constexpr uint32_t kRecoveryLimit = 400;

constexpr uint32_t kEndAddr = 0x40000000u;
constexpr uint32_t kConsoleAddr = 0x40000008u;
constexpr uint32_t kMtimecmpAddr = 0x40000010u;
constexpr uint32_t kSoftLineAddr = 0x40000018u;
constexpr uint32_t kExtLineAddr = 0x40000020u;
constexpr uint32_t kDebugLineAddr = 0x40000028u;
constexpr uint32_t kSensorAddr = 0x50000000u;
constexpr uint32_t kSensorCountAddr = 0x50000008u;
constexpr uint32_t kActuatorBase = 0x50001000u;
constexpr uint32_t kSlowBase = 0x50002000u;
constexpr uint32_t kSlverrBase = 0x50003000u;
constexpr uint32_t kDecerrBase = 0x50004000u;
constexpr uint32_t kRamBase = 0x60000000u;
constexpr uint32_t kRamBytes = 0x20000u;

constexpr uint64_t kSensorFirst = 0x1000;
constexpr uint64_t kSensorStep = 3;

struct Options {
  std::string elf;
  std::string out_dir = ".";
  uint64_t seed = 1;
  uint64_t timeout = 2000000;
  uint64_t drain = 2000;
  uint32_t end_pc = 0;
  int lat_min = 0;
  int lat_max = 0;
  int ready_pct = 100;
  int slow_latency = 400;
  std::string axi_expect;
  std::string irq_ext;
  std::string irq_soft;
  std::string debug_req;
  uint64_t mtime_step = 1;
  uint64_t mtime_div = 1;
  std::string inject;
  std::string alarm_signal;
  bool expect_alarm = false;
  uint32_t expect_status = 0;
  bool expect_status_given = false;
  int expect_rollbacks = -1;
  std::string pulse;
  std::string expect_tap_at;
  bool expect_reuse = false;
  bool expect_invalid_tap = false;
  bool expect_quiet_replay = false;
  uint32_t expect_safe = 0;
  bool expect_fault_irq = false;
  bool apb_strict = false;
  uint32_t errpin_period = 1024;
  uint64_t safe_at = 0;
  bool verbose = false;
  bool cosim = false;
  uint32_t ckpt_interval = 0;
  uint32_t bus_timeout = 0;
  std::string reset_at;
  std::string apb_setup;
  std::string expect_reg;
  bool triple = false;
  int expect_forward = -1;
  std::string expect_minority;
  int expect_fallback = -1;
  int expect_recoveries = -1;
  bool status_from_lockstep = false;
};

void fail(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
void note(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
int failure_count();

// cycle windows relative to the run bit: "100-140,300", and "1000-9000/97+20" for 20 cycles in every 97
struct Windows {
  struct Span {
    uint64_t first, last, step, width;
  };
  std::vector<Span> spans;
  void parse(const std::string &text);
  bool contains(uint64_t cycle) const;
  bool empty() const { return spans.empty(); }
};

uint64_t parse_number(const std::string &text);

// one completed device access seen on axi
struct AxiAccess {
  uint64_t cycle;
  bool write;
  uint32_t addr;
  int size;
  uint64_t data;
  int resp;
};

class AxiSlave {
 public:
  AxiSlave(Vcw_dcls_top *top, const Options &options);
  void drive();
  void sample(uint64_t cycle, bool in_reset, bool check_quiet);
  bool end_seen() const { return end_seen_; }
  void clear_end() {
    end_seen_ = false;
    end_code_ = 0;
  }
  uint64_t end_code() const { return end_code_; }
  uint64_t mtimecmp() const { return mtimecmp_; }
  bool line(uint32_t addr) const { return lines_.count(addr) && (lines_.at(addr) & 1); }
  const std::vector<AxiAccess> &log() const { return log_; }
  void clear_log() { log_.clear(); }
  bool check_expected(const std::string &path) const;
  void write_log(const std::string &path) const;
  std::function<void(bool write, uint32_t addr, int size, uint64_t prot, uint64_t cycle)> on_request;

 private:
  struct Pending {
    bool write;
    uint32_t addr;
    int size;
    uint32_t id;
    uint64_t wdata;
    uint8_t strb;
  };
  struct Beat {
    uint64_t data;
    int resp;
    uint32_t id;
    uint64_t due;
  };
  bool ready_roll();
  int latency_roll(uint32_t addr);
  uint64_t device_read(uint32_t addr, int &resp);
  int device_write(uint32_t addr, int size, uint64_t data, uint8_t strb);
  int decode(uint32_t addr) const;

  Vcw_dcls_top *top_;
  const Options &options_;
  std::mt19937_64 random_;
  std::vector<uint8_t> ram_;
  std::vector<uint8_t> slow_;
  uint64_t actuator_[512] = {};
  uint64_t sensor_pops_ = 0;
  uint64_t mtimecmp_ = ~0ull;
  std::map<uint32_t, uint64_t> lines_;
  bool end_seen_ = false;
  uint64_t end_code_ = 0;
  std::vector<AxiAccess> log_;

  bool awready_ = false, wready_ = false, arready_ = false;
  std::deque<Pending> aw_queue_;
  std::deque<std::pair<uint64_t, uint8_t>> w_queue_;
  std::deque<Beat> r_queue_, b_queue_;
  bool rvalid_ = false, bvalid_ = false;
  int reads_open_ = 0, writes_open_ = 0;
  Beat r_beat_{}, b_beat_{};

  // payload stability while valid waits for ready
  bool aw_wait_ = false, w_wait_ = false, ar_wait_ = false;
  uint64_t aw_hold_ = 0, w_hold_ = 0, w_strb_hold_ = 0, ar_hold_ = 0;
};

class ApbMaster {
 public:
  explicit ApbMaster(Vcw_dcls_top *top) : top_(top) {}
  void drive();
  void sample();
  bool idle() const { return state_ == 0 && queue_.empty(); }
  struct Op {
    bool write;
    uint32_t addr;
    uint32_t data;
    uint8_t strb;
    uint32_t rdata = 0;
    bool slverr = false;
    bool done = false;
  };
  std::shared_ptr<Op> post(bool write, uint32_t addr, uint32_t data, uint8_t strb);
  bool strict = false;

 private:
  Vcw_dcls_top *top_;
  std::deque<std::shared_ptr<Op>> queue_;
  std::shared_ptr<Op> current_;
  int state_ = 0;
  uint64_t wait_ = 0;
};

struct ElfImage {
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> segments;
  // address and length of the part of each segment that is not in the file (bss)
  std::vector<std::pair<uint64_t, uint64_t>> zero_fill;
  std::map<std::string, uint64_t> symbols;
  uint64_t entry = 0;
  bool load(const std::string &path);
};

// vpi access to the core instances: main, checker and, in a build with triple-core mode, the third core
constexpr int kCoreMain = 0;
constexpr int kCoreChecker = 1;
constexpr int kCoreThird = 2;
constexpr int kMaxCores = 3;

struct Probe {
  vpiHandle handle = nullptr;
  std::string name;
  int width = 0;
};

class CoreProbes {
 public:
  bool discover(const std::string &alarm_name);
  uint64_t read(const Probe &probe) const;
  void read_words(const Probe &probe, std::vector<uint32_t> &words) const;
  const Probe *find(int core, const std::string &leaf) const;
  std::vector<Probe> state[kMaxCores];
  std::vector<Probe> outputs[kMaxCores];
  std::string scope[kMaxCores];
  int cores = 0;
  bool has_third() const { return cores == kMaxCores; }
  Probe alarm;
  Probe third_alarm;
  bool flip(int core, size_t index, int bit);
  void list(FILE *out) const;
  // an input port of the core, which is no core state even where a constant drives it
  bool is_input(int core, const std::string &name) const { return inputs_[core].count(name) != 0; }

 private:
  void walk(vpiHandle module, int core, const std::string &prefix);
  void find_alarm(vpiHandle module, const std::string &wanted, Probe &found, bool third);
  std::map<std::string, Probe> by_name_[kMaxCores];
  std::vector<Probe> named_outputs_[kMaxCores];
  std::set<std::string> inputs_[kMaxCores];
};

// comparator lane of a core output, by its name: fetch, data, device, retire, signature, checkpoint, status
int output_lane(const std::string &name);
constexpr int kLanes = 7;
const char *core_name(int core);
int core_index(const std::string &name);

// one retire port event as compared with spike
struct RetireEvent {
  uint64_t step;
  uint64_t pc;
  uint32_t insn;
  int rd;
  uint64_t value;
  int trap_kind;
  int cause;
  uint64_t tval;
  bool input_read;
  uint64_t cycle;
  uint64_t minstret;
  bool device;
  bool gated;
  bool device_write;
  uint64_t device_addr;
  int device_size;
  uint64_t device_data;
};

// memory access of one instruction, decoded from its encoding and the registers before it
struct MemoryAccess {
  bool valid = false;
  bool load = false, store = false, amo = false, lr = false, sc = false;
  uint64_t addr = 0;
  int size = 0;
  uint64_t data = 0;
  int amo_op = 0;
};
MemoryAccess decode_access(uint32_t insn, const uint64_t *gpr);
uint64_t amo_result(int op, int size, uint64_t old, uint64_t operand);

// dtcm contents read through vpi from the bank arrays
class TcmView {
 public:
  void discover();
  bool calibrate();
  bool ready() const { return layout_; }
  bool read(uint32_t offset, uint64_t &value) const;
  void list(FILE *out) const;
  static std::vector<uint32_t> pattern_words();
  static uint64_t pattern_value(uint32_t word);

 private:
  struct Array {
    std::string name;
    std::vector<vpiHandle> words;
    int width = 0;
  };
  void walk(vpiHandle module);
  uint64_t field(const Array &array, size_t row, int offset) const;
  std::vector<Array> arrays_;
  std::set<std::string> visited_, seen_;
  bool layout_ = false;
  bool low_select_ = true;
  bool reversed_ = false;
  int offset_ = 0;
  size_t bank_array_[4] = {};
};

// replays a finished run on spike, returns the first difference or an empty string
std::string cosimulate(const ElfImage &elf, const std::vector<RetireEvent> &trace, const std::vector<AxiAccess> &axi,
                       uint64_t debug_addr, size_t &compared);

// one hart's view for the co-simulation, the lockstep pair by default
struct CosimHart {
  uint32_t id = 0;
  uint64_t boot = kItcmBase;
  uint64_t debug_addr = kDebugAddrReset;
  uint32_t itcm_base = kItcmBase;
  uint32_t dtcm_base = kDtcmBase;
  uint32_t tcm_bytes = kTcmBytes;
};
std::string cosimulate(const ElfImage &elf, const std::vector<RetireEvent> &trace, const std::vector<AxiAccess> &axi,
                       const CosimHart &target, size_t &compared);

class Testbench {
 public:
  Testbench(const Options &options, VerilatedContext *context);
  ~Testbench();
  int run();

 private:
  void tick();
  void reset();
  void reset_pulse(bool power_on, uint64_t length);
  uint32_t apb_read(uint32_t addr, bool *slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool boot();
  void sample_cores();
  void sample_safety();
  void check_gate(bool write, uint32_t addr, int size, uint64_t prot, uint64_t cycle);
  void inject_fault();
  void finish_checks();
  void write_trace();

  // rollback checks, tb_rollback.cpp
  void calibrate_dtcm();
  void track_checkpoints();
  void retire_event(RetireEvent &event);
  void apply_event(RetireEvent &event);
  void begin_rollback(bool third_alarm = false);
  void finish_rollback(const RetireEvent &first);
  void take_snapshot(int core);
  void check_restore(int core);
  void check_device_stream();
  void check_rollback_status();
  void check_checkpoints();
  void trigger(const std::string &kind, uint64_t count);

  const Options &options_;
  VerilatedContext *context_;
  std::unique_ptr<Vcw_dcls_top> top_;
  std::unique_ptr<AxiSlave> axi_;
  std::unique_ptr<ApbMaster> apb_;
  CoreProbes probes_;
  ElfImage elf_;
  Windows irq_ext_, irq_soft_, debug_req_;

  uint64_t cycle_ = 0;
  uint64_t run_cycle_ = 0;
  bool running_ = false;
  bool in_reset_ = true;
  uint64_t reset_fall_cycle_ = 0;
  uint64_t mtime_ = 0;
  bool rollback_build_ = true;
  uint64_t debug_addr_ = kDebugAddrReset;
  int double_error_words_ = 0;

  // retire stream, rolled-back stretches removed
  std::vector<RetireEvent> trace_;
  bool end_retired_ = false;
  uint64_t end_retire_cycle_ = 0;

  // device request history of each core for the gate check
  struct DeviceRequest {
    uint64_t first_cycle;
    bool write;
    uint64_t addr;
    uint64_t size;
    uint64_t wdata;
    uint64_t priv;
  };
  std::deque<DeviceRequest> presented_[2];
  bool dev_valid_last_[2] = {false, false};
  DeviceRequest last_main_{};
  bool have_main_ = false;
  uint64_t gate_checked_ = 0;
  std::deque<uint64_t> expected_write_data_;
  uint64_t device_wait_events_ = 0;

  // safety outputs and the testbench's own output compare
  uint64_t safe_state_cycle_ = 0, fault_irq_cycle_ = 0;
  bool safe_state_seen_ = false, fault_irq_seen_ = false;
  int last_err_pin_ = -1;
  uint64_t err_toggles_ = 0, err_toggles_after_safe_ = 0, last_toggle_cycle_ = 0, first_toggle_cycle_ = 0;
  std::deque<std::vector<uint32_t>> main_history_;
  uint64_t divergence_cycle_ = 0;
  std::string divergence_signal_;
  bool diverged_ = false;
  uint64_t alarm_cycle_ = 0;
  bool alarm_seen_ = false;
  bool injected_ = false;
  uint64_t inject_cycle_ = 0;

  // flips, each armed by a cycle count or by an event of the run
  struct Injection {
    std::string core, signal, bit, trigger;
    uint64_t count = 1, delay = 0, cycle = 0;
    bool armed = false, done = false;
  };
  std::vector<Injection> injections_;

  // interrupt and debug levels raised by an event of the run for a number of cycles
  struct Pulse {
    std::string line, trigger;
    uint64_t count = 1, delay = 0, width = 1, start = 0;
    bool armed = false;
  };
  std::vector<Pulse> pulses_;
  bool pulse_high(const std::string &line) const;
  std::map<std::string, uint64_t> trigger_counts_;

  // alarms and the divergences that caused them
  struct Episode {
    uint64_t divergence;
    std::string signal;
    uint64_t alarm;
  };
  std::vector<Episode> episodes_;
  std::vector<uint64_t> alarm_cycles_;
  bool alarm_high_ = false;

  // architectural model built from the verified retire stream
  uint64_t gpr_[32] = {};
  uint64_t restore_gpr_[32] = {};
  std::map<uint32_t, uint64_t> dtcm_model_;
  struct UndoRecord {
    uint64_t step;
    uint32_t offset;
    uint64_t old;
  };
  std::vector<UndoRecord> journal_;
  std::vector<std::pair<uint64_t, uint32_t>> dmem_writes_;
  TcmView dtcm_;

  // checkpoints seen on the state tap, and rollbacks seen on the retire port
  struct Checkpoint {
    uint64_t tap_cycle;
    std::vector<uint64_t> words;
    bool device_presented = false;
    bool counted = true;
  };
  std::vector<Checkpoint> validated_;
  uint64_t invalidated_taps_ = 0;
  uint64_t reused_taps_ = 0;
  uint64_t replayed_traps_ = 0;
  uint64_t retired_since_validation_ = 0;
  uint64_t taps_in_replay_ = 0;

  // status registers read over apb while a rollback runs
  struct StatusRead {
    std::shared_ptr<ApbMaster::Op> op;
    uint32_t offset;
    bool in_rollback;
  };
  std::vector<StatusRead> status_reads_;
  void check_status_reads();
  uint64_t hold_start_ = 0, longest_freeze_ = 0, requests_seen_ = 0;
  bool hold_last_ = false, request_last_ = false;
  std::vector<Checkpoint> pending_taps_;
  Checkpoint newest_{};
  uint64_t taps_seen_ = 0;
  // a recovery from an alarm: a rollback, or in triple-core mode a forward recovery from the donor
  struct Rollback {
    uint64_t alarm;
    Checkpoint target;
    uint64_t horizon;
    uint64_t halt_seen = 0, resume = 0, first_retire = 0;
    bool done = false;
    bool first_is_device = false;
    std::set<uint32_t> words;
    bool third_alarm = false;
    uint64_t divergence = 0;
    int minority = -1;       // predicted minority core of a forward recovery, -1 for a rollback
    int fallback = -1;       // predicted FORWARD_STATUS.FALLBACK of a rollback, -1 when any reason fits
    bool decided = false;
    bool forward = false;    // resumed at the donor's state rather than at the newest checkpoint
    uint64_t donor_step = 0;
    uint64_t first_step = 0;
  };
  std::vector<Rollback> rollbacks_;
  std::map<uint64_t, RetireEvent> replay_expect_;
  struct Snapshot {
    uint64_t cycle = 0;
    std::vector<uint64_t> words;
    std::map<uint32_t, uint64_t> dtcm;
    bool valid = false;
  };
  Snapshot snapshot_[kMaxCores];
  uint64_t checker_check_at_ = 0;
  uint64_t third_check_at_ = 0;

  // triple-core mode: retire streams of every core, the third core's own compare and its alarms
  bool triple_ = false;
  bool read_retire(int core, RetireEvent &event);
  void compare_third(const std::vector<uint32_t> &main, const std::vector<uint32_t> &checker,
                     const std::vector<uint32_t> &third);
  void decide_forward(Rollback &recovery, const std::vector<uint32_t> &main, const std::vector<uint32_t> &checker,
                      const std::vector<uint32_t> &third);
  void finish_forward(Rollback &recovery, const RetireEvent &first);
  void check_forward_status();
  uint32_t expected_fault_status(uint32_t given) const;
  int donor_of(const Rollback &recovery) const {
    return recovery.third_alarm ? kCoreChecker : kCoreThird;
  }
  std::deque<RetireEvent> recent_[kMaxCores];
  std::deque<std::vector<uint32_t>> checker_history_;
  struct ThirdEpisode {
    uint64_t driven;
    std::string signal;
  };
  std::vector<ThirdEpisode> third_episodes_;
  std::vector<uint64_t> third_alarm_cycles_;
  bool third_alarm_high_ = false;
  bool third_stopped_ = false;
  uint64_t main_compare_stop_ = 0;
  bool triple_build_ = false;
  bool halted_last_ = false;
  uint64_t last_fault_ack_ = 0;
};
