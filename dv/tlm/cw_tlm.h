#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace cw_tlm {

// fault sources, bit positions in FAULT_STATUS
enum FaultSource {
  kFaultTcmCorr = 0,
  kFaultLogCorr = 1,
  kFaultAlarm = 2,
  kFaultRecovered = 3,
  kFaultEscalated = 4,
  kFaultCmpPair = 5,
  kFaultSelftest = 6,
  kFaultTcmUncorr = 7,
  kFaultLogUncorr = 8,
  kFaultWatchdog = 9,
  kFaultReaction = 10,
  kFaultBusTimeout = 11,
  kFaultBusError = 12,
  kFaultRbInterrupted = 13,
  kFaultAlarmFatal = 14,
  kFaultSafeReq = 15,
  kFaultRbWindow = 16,
  kFaultRbLimit = 17,
  kFaultRbMismatch = 18,
  kFaultAlarmThird = 19,
  kFaultForward = 20,
};

constexpr int kFaultSources = 21;
constexpr uint32_t kFaultMask = (1u << kFaultSources) - 1;

enum FaultClass { kClassNone, kClassCorrected, kClassRecovered, kClassFatal };

FaultClass fault_class(int source);
uint32_t class_mask(FaultClass which);
const char *fault_name(int source);

// register offsets
enum RegisterOffset : uint32_t {
  kId = 0x000,
  kBuild = 0x004,
  kLock = 0x008,
  kCtrl = 0x00C,
  kStatus = 0x010,
  kMode = 0x014,
  kBootAddr = 0x018,
  kBootAddr1 = 0x01C,
  kDebugAddr = 0x020,
  kCkptInterval = 0x024,
  kBusTimeout = 0x028,
  kScrubInterval = 0x02C,
  kWdgCtrl = 0x030,
  kWdgMin = 0x034,
  kWdgMax = 0x038,
  kWdgKick = 0x03C,
  kReactTimeout = 0x040,
  kErrpinPeriod = 0x044,
  kFaultIrqEn = 0x048,
  kFaultStatus = 0x04C,
  kFaultAck = 0x050,
  kFaultFirst = 0x054,
  kAlarmCount = 0x058,
  kRollbackCount = 0x05C,
  kCorrCount = 0x060,
  kEccAddr = 0x064,
  kBusErrAddr = 0x068,
  kCkptCount = 0x06C,
  kCkptHold = 0x070,
  kRunCycles = 0x074,
  kLastRecovery = 0x078,
  kSelftestStatus = 0x07C,
  kSelftestPeriod = 0x080,
  kEccInject = 0x084,
  kSafeReq = 0x088,
  kForwardStatus = 0x08C,
  kForwardCountMain = 0x090,
  kForwardCountCheck = 0x094,
  kForwardCountThird = 0x098,
};

// cores of triple-core mode, as FORWARD_STATUS.MINORITY names them
enum Minority { kMinorityMain = 0, kMinorityChecker = 1, kMinorityThird = 2, kMinorityNone = 3 };

// reasons of FORWARD_STATUS.FALLBACK
enum Fallback {
  kFallbackNone = 0,
  kFallbackNoMajority = 1,
  kFallbackBothAlarms = 2,
  kFallbackSplit = 3,
  kFallbackSignature = 4,
  kFallbackDtcmWrite = 5,
};

constexpr uint32_t kLockKey1 = 0x4C4F434Bu;
constexpr uint32_t kLockKey2 = 0xB3B0BCB4u;
constexpr uint32_t kKickKey = 0x4B49434Bu;
constexpr uint32_t kSafeReqKey = 0x53414645u;
constexpr uint32_t kIdValue = 0x43570100u;

enum Domain { kConstant, kPowerOn, kFunctional };
enum Access { kRO, kRW, kWO, kW1C, kCtrlAccess, kLockAccess };

struct RegisterInfo {
  uint32_t offset;
  const char *name;
  Domain domain;
  bool locked;
  Access access;
  uint32_t reset;
  uint32_t mask;  // writable and readable bits
};

const std::vector<RegisterInfo> &register_table();
const RegisterInfo *register_info(uint32_t offset);

struct BuildConfig {
  bool split = true;
  bool rollback = true;
  bool periodic_selftest = true;
  bool triple = true;
  // set when the recovery units are present in the design under test
  bool recovery_built = false;
  bool alarm_fatal() const { return !rollback || !recovery_built; }
  // triple-core mode needs the rollback path
  bool triple_built() const { return triple && rollback; }
  uint32_t build_value() const {
    return (split ? 1u : 0u) | (rollback ? 2u : 0u) | (periodic_selftest ? 4u : 0u) | (triple_built() ? 8u : 0u);
  }
};

class Recovery;

// Island-level model of the register block, fault collection, watchdog, error pin and, when the
// recovery units are built, the rollback path, stepped one clock cycle at a time. Requests are
// given for the current cycle and take effect at its end; tick() moves to the next cycle.
class Island {
 public:
  explicit Island(const BuildConfig &build);
  ~Island();
  void configure(const BuildConfig &build);

  void power_on_reset();
  void functional_reset(bool asserted);
  bool functional_in_reset() const { return functional_reset_; }
  // the current cycle is the quiesce cycle, the last one before the functional reset is asserted
  void quiesce() { quiesce_ = true; }
  bool quiescing() const { return quiesce_; }

  // register accesses, false means PSLVERR or an error response
  bool apb_write(uint32_t offset, uint32_t data, uint8_t strobe = 0xF);
  bool apb_read(uint32_t offset, uint32_t &data) const;
  bool core_write(uint32_t offset, uint32_t data, int size = 2);
  bool core_read(uint32_t offset, uint32_t &data, int size = 2) const;

  // external conditions of the current cycle
  void report(int source) { reports_ |= 1u << source; }
  void set_init_done(bool done) { init_done_ = done; }
  void set_selftest_busy(bool busy) { selftest_busy_ = busy; }
  void ecc_report(uint32_t address, int source);
  void bus_error_address(uint32_t address) {
    bus_err_given_ = address;
    bus_err_pending_ = true;
  }

  // a main core output that differs from the checker, driven age cycles ago
  void divergence(unsigned age = 0);
  // a third-core output that differs from the main core's or the checker's, driven by the third core age
  // cycles ago; its alarm comes two cycles after the third core drove it
  void third_divergence(unsigned age = 0);
  // triple-core mode in effect, taken from MODE.TRIPLE in the last cycle of every functional reset
  bool triple() const { return triple_active_; }
  void window_write();

  void tick();

  const BuildConfig &build() const { return build_; }
  Recovery *recovery() { return recovery_.get(); }
  const Recovery *recovery() const { return recovery_.get(); }
  uint64_t cycle() const { return cycle_; }
  uint32_t value(uint32_t offset) const;
  uint32_t fault_status() const { return fault_status_; }
  uint32_t fault_first() const { return fault_first_; }
  bool safe_state() const { return safe_aggregator_ || safe_watchdog_; }
  bool fault_irq() const;
  bool err_pin() const { return err_pin_; }
  bool alarm() const { return alarm_now_; }
  bool run() const { return ctrl_ & 1; }
  bool cores_halted() const { return !run() || safe_state(); }
  uint64_t alarm_cycle() const { return alarm_cycle_; }
  uint64_t safe_state_cycle() const { return safe_state_cycle_; }
  bool reaction_running() const { return react_running_; }

 private:
  bool write_common(uint32_t offset, uint32_t data, bool apb);
  bool read_common(uint32_t offset, uint32_t &data) const;
  void apply(uint32_t offset, uint32_t data);
  void restart_recovery();

  BuildConfig build_;
  std::unique_ptr<Recovery> recovery_;
  uint64_t cycle_ = 0;
  bool functional_reset_ = false;
  bool quiesce_ = false;
  bool init_done_ = false;
  bool selftest_busy_ = true;

  uint32_t config_[64] = {};
  std::vector<std::pair<uint32_t, uint32_t>> deferred_;
  uint32_t ctrl_ = 0;
  bool locked_ = false;
  bool lock_armed_ = false;

  uint32_t reports_ = 0;
  uint32_t fault_status_ = 0;
  uint32_t clear_mask_ = 0;
  uint32_t fault_first_ = 0;
  bool safe_aggregator_ = false;
  bool safe_watchdog_ = false;
  uint64_t safe_state_cycle_ = 0;
  uint32_t alarm_count_ = 0, rollback_count_ = 0, corr_count_ = 0;
  bool triple_active_ = false;
  uint32_t forward_status_ = 3;
  uint32_t forward_count_[3] = {0, 0, 0};
  uint32_t run_cycles_ = 0;
  uint32_t last_recovery_ = 0;
  uint32_t ecc_addr_ = 0, bus_err_addr_ = 0;
  uint32_t ecc_given_ = 0, bus_err_given_ = 0;
  bool bus_err_pending_ = false;
  int ecc_rank_ = 99;
  int safe_req_delay_ = 0;

  // detection pipeline, bit k set means alarm k cycles from now
  uint32_t alarm_pipe_ = 0;
  bool alarm_now_ = false;
  bool alarm_last_ = false;
  uint64_t alarm_cycle_ = 0;

  // watchdog
  bool wdg_running_ = false;
  bool wdg_stopped_ = false;
  uint64_t wdg_start_ = 0;
  bool wdg_kick_ = false;
  bool wdg_early_ = false;
  int wdg_fault_delay_ = 0;

  // reaction timer
  bool react_running_ = false;
  uint64_t react_deadline_ = 0;
  bool ack_now_ = false, ack_effective_ = false;

  // error pin
  bool err_pin_ = false;
  uint32_t err_count_ = 0;
};

// Checkpoint, undo, replay, gate record and escalation of a build with the rollback
// path, fed with the events seen at the main core and the gate.
class Recovery {
 public:
  enum Kind { kRetire, kException, kInterrupt, kDebug };
  enum Cause { kCauseInterval = 1, kCauseDevice, kCauseUndo, kCauseReplay, kCauseHorizon };
  enum Phase { kRunning, kHalting, kRestoring, kFailed };

  struct Event {
    uint64_t step = 0;
    Kind kind = kRetire;
    int cause = 0;           // interrupt cause, or dcsr.cause for a debug entry
    bool input_read = false;
    int csr = 0;             // input read: 0xC01 time, 0xC00 cycle, 0xB00 mcycle, 0x344 mip
    uint64_t value = 0;
    bool device = false;     // a device access that retires or faults
    bool store = false;      // a dtcm store or amo that retires
  };

  struct Request {
    bool write = false;
    uint32_t address = 0;
    int size = 0;
    uint64_t data = 0;
    bool operator==(const Request &other) const {
      return write == other.write && address == other.address && size == other.size &&
             (!write || data == other.data);
    }
  };

  struct Response {
    uint64_t data = 0;
    bool error = false;
  };

  struct ReplayEntry {
    uint64_t step = 0;
    Kind kind = kInterrupt;  // kRetire for an input read
    int cause = 0;
    int csr = 0;
    uint64_t value = 0;
    int flipped = 0;         // bits in error in the stored word
  };

  struct UndoEntry {
    uint32_t address = 0;
    uint64_t old_data = 0;
    int flipped = 0;
    uint64_t cycle = 0;  // append
  };

  struct Escalation {
    int rule = 0;
    uint64_t cycle = 0;
    std::string reason;
  };

  struct RollbackResult {
    uint64_t alarm_cycle = 0;
    uint64_t target_step = 0;
    uint32_t target_serial = 0;
    uint64_t horizon = 0;
    bool replay = false;
    bool record_armed = false;
    std::vector<UndoEntry> unwound;   // newest first
    std::vector<ReplayEntry> to_replay;
    uint64_t flush_cycle = 0;
    uint64_t first_retire_cycle = 0;
    uint64_t recovery_cycles = 0;
    // Entries of unwound written back, counted from the newest. Bank waits can hold the unwind
    // back, so an escalation by the cycle limit leaves a count anywhere in the range.
    size_t applied_min = 0;
    size_t applied_max = 0;

    // triple-core mode: a forward recovery, or the rollback that it fell back to
    bool triple = false;
    bool third_alarm = false;
    bool forward = false;
    int minority = -1;
    int fallback = 0;
    uint64_t fallback_cycle = 0;
    uint64_t recovery_cycle = 0;  // C, the main core's cycle whose outputs the donor holds
    uint64_t point_step = 0;
    size_t point_undo = 0;
    bool point_reused = false;
    // After a failed signature check the rollback unwinds from the recovery point's position, from
    // this cycle, behind the entries that the forward restore undid.
    uint64_t restart = 0;
    size_t forward_entries = 0;
  };

  // DTCM data by word address
  using Dtcm = std::map<uint32_t, uint64_t>;

  explicit Recovery(uint32_t interval = 1024, bool rollback = true, uint32_t serial_bits = 8);

  void set_interval(uint32_t interval) { interval_ = interval; }

  // undo entries given by store() as each store is performed, with the word and its old data,
  // instead of empty entries taken from the retire stream
  void set_performed_stores(bool on) { performed_stores_ = on; }

  // inputs, each in the cycle given; cycles must not go backwards
  void retire(uint64_t cycle, const Event &event);
  void store(uint64_t cycle, uint32_t address, uint64_t old_data);
  void request(uint64_t cycle, Cause cause);
  void hold(uint64_t cycle);  // a cycle in which the main core is held for a checkpoint
  void tap(uint64_t cycle, uint64_t step, uint64_t mcycle = 0);
  void reuse(uint64_t cycle, uint64_t step);
  void present(uint64_t cycle, const Request &request);
  bool can_commit(uint64_t cycle) const;
  bool commit(uint64_t cycle);
  void respond(uint64_t cycle, const Response &response);
  void returned(uint64_t cycle);  // the gate returns the response of the presented access to the main core
  void wfi(uint64_t cycle);       // a cycle in which the running main core has a wfi in its memory stage
  void divergence(uint64_t cycle);
  void flush(uint64_t cycle);  // main core flushed by the rollback
  void advance(uint64_t cycle);
  void close(uint64_t cycle);  // every input of this cycle has been given

  // stored words with bits in error, one bit corrected and two uncorrectable
  void flip_undo(size_t age, int bits);    // age 0 is the newest live entry
  void flip_replay(size_t age, int bits);  // age 0 is the newest entry
  void flip_buffer(bool target, int bits, int word = 0);  // word in restore order, 0 is the pc
  void flip_record(int bits);
  void flip_request(int bits);  // the record's request word, read by every arm decision

  // stored words changed together with their check bits
  void replace_replay(size_t age, const ReplayEntry &entry);
  void replace_record(const Request &request);
  void replace_record_tag(uint32_t tag);

  // the rollback controller's cycle count moved forward by a write to its state
  void skip_counted_cycles(uint64_t cycles);

  // The unwind presents its first entry once the TCM has delivered the old data of every store
  // accepted before the flush, and one entry a cycle after that.
  static constexpr uint64_t kUnwindDelay = 5;
  // an entry's check result is reported this many cycles after the unwind reads it
  static constexpr uint64_t kUndoCheckDelay = 4;
  static uint64_t unwind_start(const RollbackResult &rollback) {
    return rollback.restart ? rollback.restart : rollback.flush_cycle + kUnwindDelay;
  }
  static size_t unwind_entries(const RollbackResult &rollback) {
    return rollback.unwound.size() - (rollback.restart ? rollback.forward_entries : 0);
  }
  // the unwind presents entry k to the DTCM this many cycles after its read
  static constexpr uint64_t kUnwindWriteDelay = 3;
  // The restore runs beside the unwind, one word a cycle from the unwind start: the pc, x1 to x31
  // and the other 26 words of the state tap.
  static constexpr uint64_t kRestoreWords = 31 + 27;
  // a restore word's check result is reported this many cycles after its read
  static constexpr uint64_t kRestoreCheckDelay = 2;
  // The replay rewind and the record arm come in one cycle, once the last restore word has reached
  // the checker core, or in triple-core mode the third core, and the DTCM has taken the last unwind write.
  static uint64_t arm_cycle(const RollbackResult &rollback) {
    return unwind_start(rollback) +
           std::max<uint64_t>(kRestoreWords + (rollback.triple ? 8 : 6), unwind_entries(rollback) + 7);
  }
  // forward sequence, counted from the unwind start S: the signature check and the validation of P
  static constexpr uint64_t kSignatureCheck = 64;
  static constexpr uint64_t kPointValidation = 65;
  // the third core's decoder reports a restore word four cycles after the main core's
  static constexpr uint64_t kThirdRestoreCheckDelay = kRestoreCheckDelay + 4;
  // the record is read every cycle from the arm, and an error is reported two cycles after its read
  static constexpr uint64_t kRecordCheckDelay = 2;
  // a replay entry's check result is reported this many cycles after its read
  static constexpr uint64_t kReplayCheckDelay = 3;

  // triple-core mode
  void set_triple(bool on) { triple_ = on; }
  bool triple() const { return triple_; }
  struct Vote {
    bool main = true;    // the third core agreed with the main core on every lane
    bool check = true;   // and with the checker on every lane
    bool split = false;  // every lane agreed with one of the two, not all with the same one
  };
  // vote on the third core's outputs of the cycle given, presented two cycles later; a cycle without
  // a call agreed with both cores
  void vote(uint64_t cycle, const Vote &result);
  // a third-core output that differs, driven in the cycle given; the third-core alarm follows in cycle+2
  void third_divergence(uint64_t cycle);
  // an event on the retire port of the checker or the third core in the cycle given
  void core_retire(int core, uint64_t cycle, uint64_t step);
  // the restored cores' signatures will differ from the fold of the restore words
  void signature_mismatch() { signature_fail_ = true; }
  bool forward_active() const { return forward_active_; }
  uint32_t forward_count(int core) const { return core >= 0 && core < 3 ? forward_count_[core] : 0; }
  // FORWARD_STATUS loads up to the cycle given: the minority of a completed forward recovery, or with
  // fallback the reason of a fallback
  std::vector<int> take_forward_events(uint64_t cycle, bool fallback);

  // DTCM after the first applied entries of a rollback have been written back
  static Dtcm unwind(const Dtcm &before, const std::vector<UndoEntry> &unwound, size_t applied);
  // every count in the rollback's range that turns before into after
  static std::vector<size_t> unwind_counts(const RollbackResult &rollback, const Dtcm &before, const Dtcm &after);

  // during re-execution: what the replayer presents and the gate answers
  bool replay_active() const { return replay_; }
  bool replay_next(ReplayEntry &entry) const;
  // entry by its place in the log since reset
  bool replay_entry(size_t index, ReplayEntry &entry) const {
    if (index >= replay_log_.size()) return false;
    entry = replay_log_[index];
    return true;
  }
  bool record_armed() const { return record_armed_; }
  bool answered_from_record(const Request &request, Response &response);

  // fault reports of cycles up to the one given, FAULT_STATUS bit positions
  uint32_t take_reports(uint64_t cycle);

  // outcome
  Phase phase() const { return phase_; }
  bool in_rollback() const { return phase_ == kHalting || phase_ == kRestoring; }
  // from the alarm to the first retirement after the resume, also when an escalation came between
  bool rollback_open() const { return open_; }
  const std::vector<RollbackResult> &rollbacks() const { return rollbacks_; }
  const std::vector<Escalation> &escalations() const { return escalations_; }
  const std::vector<std::string> &violations() const { return violations_; }
  bool safe_state() const { return !escalations_.empty() || fatal_; }
  uint32_t fault_status() const { return fault_status_; }
  uint64_t bus_transactions() const { return bus_transactions_; }
  uint32_t checkpoint_count() const { return checkpoint_count_; }
  uint32_t hold_cycles() const { return hold_cycles_; }
  uint32_t rollback_count() const { return rollback_count_; }
  uint64_t last_recovery() const { return last_recovery_; }
  uint64_t newest_step() const { return buffers_[newest_].step; }
  uint32_t newest_serial() const { return buffers_[newest_].serial; }
  uint64_t next_step() const { return next_step_; }
  uint64_t horizon() const { return horizon_; }
  uint64_t pending_causes() const { return causes_; }
  bool tap_pending() const { return tap_pending_; }
  uint64_t last_validation() const { return last_validation_; }
  uint64_t commit_cycle() const { return commit_cycle_; }
  size_t undo_live() const { return undo_.size() - undo_freed_; }
  size_t undo_appended() const { return undo_.size(); }
  size_t replay_reserved() const { return reserved_; }
  size_t replay_log_size() const { return replay_log_.size() - replay_freed_; }
  size_t replay_appended() const { return replay_log_.size(); }
  bool window_open() const { return window_; }
  bool deciding() const { return deciding_; }
  std::string gate_state() const;
  uint64_t mcycle() const { return mcycle_; }
  void set_mcycle(uint64_t value, bool inhibit) { mcycle_ = value; cy_inhibit_ = inhibit; }

 private:
  struct Buffer {
    bool valid = false;
    uint64_t step = 0;
    uint32_t serial = 0;
    size_t undo_position = 0;
    size_t replay_position = 0;
    uint64_t mcycle = 0;
    int flipped = 0;
    int flipped_word = 0;
  };
  struct Pending {
    uint64_t cycle;
    Event event;
    bool recordable;
  };
  struct Record {
    bool exists = false;
    uint32_t tag = 0;
    Request request;
    Response response;
    bool outstanding = false;
    bool before_rollback = false;
    int flipped = 0;
    int request_flipped = 0;
  };

  // cycles from a cause to its boundary: the freeze limit, the compare pipeline and the verified stream
  static constexpr uint64_t kServeSlack = 24;

  void raise(uint64_t cycle, Cause cause);
  void escalate(uint64_t cycle, int rule, const std::string &reason);
  void report(uint64_t cycle, int source);
  void alarm(uint64_t cycle);
  void start_rollback(uint64_t alarm_cycle);
  void schedule_checks(uint64_t cycle, const Buffer &restored);
  void third_alarm(uint64_t cycle);
  void both_alarms(uint64_t cycle);
  void begin_forward(uint64_t cycle, bool third);
  void decide_forward(uint64_t cycle);
  void fallback(uint64_t cycle, int reason);
  void restore_forward(uint64_t cycle);
  void check_signature(uint64_t cycle);
  void validate_point(uint64_t cycle);
  void validate(uint64_t cycle);
  void retire_record();
  void read_armed_record(uint64_t cycle, int bits);
  void verify(uint64_t cycle, const Pending &pending);
  void prefetch(uint64_t cycle);
  void read_replay_entry(uint64_t cycle, size_t index);
  void violation(uint64_t cycle, const std::string &text);
  bool recordable(const Event &event) const;
  bool device_waiting(uint64_t cycle) const;
  bool outside_wait(uint64_t cycle) const;

  uint32_t interval_;
  bool rollback_build_;
  uint32_t serial_mask_;
  uint64_t now_ = 0;
  uint64_t next_step_ = 0;
  uint64_t verified_next_ = 0;

  Buffer buffers_[2];
  int newest_ = 0;
  uint32_t serial_ = 0;
  bool tap_pending_ = false;
  uint64_t tap_cycle_ = 0;
  Buffer tapped_;
  uint64_t causes_ = 0;
  uint64_t cause_cycle_ = 0;
  bool held_ = false;
  uint64_t held_from_ = 0;
  uint64_t last_hold_cycle_ = ~0ull;
  uint32_t hold_cycles_ = 0;
  uint64_t last_validation_ = 0;
  uint64_t retired_since_validation_ = 0;
  uint32_t checkpoint_count_ = 0;
  uint32_t rollback_count_ = 0;

  std::vector<UndoEntry> undo_;
  size_t undo_freed_ = 0;
  size_t undo_mark_ = 0;
  bool performed_stores_ = false;

  std::vector<ReplayEntry> replay_log_;
  size_t replay_freed_ = 0;
  size_t reserved_ = 0;
  std::deque<Pending> pending_;
  bool stream_stopped_ = false;

  // alarm and rollback
  Phase phase_ = kRunning;
  bool open_ = false;
  uint64_t alarm_at_ = ~0ull;
  uint64_t first_fail_ = ~0ull;
  bool fatal_ = false;
  uint64_t rollback_start_ = 0;
  uint64_t outside_wait_ = 0;
  uint64_t closed_ = 0;
  uint64_t wfi_cycle_ = ~0ull;
  uint64_t last_recovery_ = 0;

  // replay and recovery window
  bool replay_ = false;
  size_t replay_cursor_ = 0;
  size_t replay_end_ = 0;
  uint64_t arm_at_ = ~0ull;

  // replayer prefetch: entries read in log order into a queue of two, from which each moves to the
  // slot of its kind, input read or trap entry; kNone marks an empty place
  static constexpr size_t kNone = ~size_t(0);
  size_t fetch_next_ = 0;
  size_t fetch_pending_ = kNone;
  std::deque<size_t> fetch_queue_;
  size_t read_slot_ = kNone;
  size_t event_slot_ = kNone;
  uint64_t replay_error_at_ = ~0ull;
  uint64_t horizon_ = 0;
  bool window_ = false;
  uint64_t mcycle_ = 0;
  bool cy_inhibit_ = false;

  // gate
  bool presented_ = false;
  uint64_t present_cycle_ = 0;
  Request present_request_;
  uint64_t present_step_ = 0;
  bool committed_ = false;
  uint64_t commit_cycle_ = 0;
  Record record_;
  bool record_armed_ = false;
  bool answered_ = false;
  bool returned_ = false;
  bool record_retire_on_response_ = false;
  uint64_t bus_transactions_ = 0;

  uint32_t fault_status_ = 0;
  std::vector<std::pair<uint64_t, uint32_t>> reports_;
  std::vector<RollbackResult> rollbacks_;
  std::vector<Escalation> escalations_;
  std::vector<std::string> violations_;

  // triple-core mode
  bool triple_ = false;
  bool deciding_ = false;        // from the alarm to the decision
  bool forward_active_ = false;  // STATUS.FORWARD
  bool forward_ = false;         // decided forward, until the first retirement
  bool forward_window_ = false;  // the window closes only with a checkpoint tapped after the resume
  bool signature_fail_ = false;
  uint64_t forward_alarm_ = 0;
  uint64_t forward_restore_ = ~0ull;
  uint64_t third_alarm_at_ = ~0ull;
  Buffer point_;
  std::map<uint64_t, Vote> votes_;
  std::deque<std::pair<uint64_t, uint64_t>> core_events_[3];
  std::deque<uint64_t> main_retires_;
  std::vector<std::pair<uint64_t, int>> minority_events_, fallback_events_;
  uint32_t forward_count_[3] = {0, 0, 0};
};

}  // namespace cw_tlm
