#include "cw_tlm.h"

#include <algorithm>
#include <cstdio>

namespace cw_tlm {

namespace {

const char *kFaultNames[kFaultSources] = {
    "TCM_CORR",   "LOG_CORR",   "ALARM",    "RECOVERED",   "ESCALATED",      "CMP_PAIR",    "SELFTEST",
    "TCM_UNCORR", "LOG_UNCORR", "WATCHDOG", "REACTION",    "BUS_TIMEOUT",    "BUS_ERROR",   "RB_INTERRUPTED",
    "ALARM_FATAL", "SAFE_REQ",  "RB_WINDOW", "RB_LIMIT",   "RB_MISMATCH", "ALARM_THIRD", "FORWARD"};

const FaultClass kClasses[kFaultSources] = {
    kClassCorrected, kClassCorrected, kClassNone,      kClassRecovered, kClassFatal, kClassFatal, kClassFatal,
    kClassFatal,     kClassFatal,     kClassFatal,     kClassFatal,     kClassCorrected, kClassCorrected, kClassFatal,
    kClassFatal,     kClassFatal,     kClassFatal,     kClassFatal,     kClassFatal,     kClassNone,
    kClassRecovered};

// sources that report from the functional domain, ignored from the quiesce cycle to the end of the reset
constexpr uint32_t kFunctionalSources = (1u << kFaultTcmCorr) | (1u << kFaultLogCorr) | (1u << kFaultAlarm) | (1u << kFaultRecovered) |
                                        (1u << kFaultEscalated) | (1u << kFaultCmpPair) | (1u << kFaultSelftest) |
                                        (1u << kFaultTcmUncorr) | (1u << kFaultLogUncorr) | (1u << kFaultBusTimeout) |
                                        (1u << kFaultBusError) | (1u << kFaultAlarmFatal) | (1u << kFaultRbWindow) |
                                        (1u << kFaultRbLimit) | (1u << kFaultRbMismatch) | (1u << kFaultAlarmThird) |
                                        (1u << kFaultForward);
constexpr uint32_t kRecoveredSources = (1u << kFaultRecovered) | (1u << kFaultForward);

}  // namespace

FaultClass fault_class(int source) { return source >= 0 && source < kFaultSources ? kClasses[source] : kClassNone; }

uint32_t class_mask(FaultClass which) {
  uint32_t mask = 0;
  for (int i = 0; i < kFaultSources; i++)
    if (kClasses[i] == which) mask |= 1u << i;
  return mask;
}

const char *fault_name(int source) { return source >= 0 && source < kFaultSources ? kFaultNames[source] : "?"; }

const std::vector<RegisterInfo> &register_table() {
  static const std::vector<RegisterInfo> table = {
      {kId, "ID", kConstant, false, kRO, kIdValue, 0xFFFFFFFF},
      {kBuild, "BUILD", kConstant, false, kRO, 0xF, 0xF},
      {kLock, "LOCK", kPowerOn, false, kLockAccess, 0, 0x1},
      {kCtrl, "CTRL", kFunctional, false, kCtrlAccess, 0, 0x3},
      {kStatus, "STATUS", kFunctional, false, kRO, 0x40, 0x3FF},
      {kMode, "MODE", kPowerOn, true, kRW, 0, 0x3},
      {kBootAddr, "BOOT_ADDR", kPowerOn, true, kRW, 0x80000000u, 0xFFFFFFFE},
      {kBootAddr1, "BOOT_ADDR1", kPowerOn, true, kRW, 0x80008000u, 0xFFFFFFFE},
      {kDebugAddr, "DEBUG_ADDR", kPowerOn, true, kRW, 0x80000800u, 0xFFFFFFFE},
      {kCkptInterval, "CKPT_INTERVAL", kPowerOn, true, kRW, 0x400, 0xFFFFFFFF},
      {kBusTimeout, "BUS_TIMEOUT", kPowerOn, true, kRW, 0x1000, 0xFFFFFFFF},
      {kScrubInterval, "SCRUB_INTERVAL", kFunctional, false, kRW, 0x400, 0xFFFFFFFF},
      {kWdgCtrl, "WDG_CTRL", kPowerOn, true, kRW, 0, 0x1},
      {kWdgMin, "WDG_MIN", kPowerOn, true, kRW, 0, 0xFFFFFFFF},
      {kWdgMax, "WDG_MAX", kPowerOn, true, kRW, 0x00FFFFFF, 0xFFFFFFFF},
      {kWdgKick, "WDG_KICK", kPowerOn, false, kWO, 0, 0},
      {kReactTimeout, "REACT_TIMEOUT", kPowerOn, true, kRW, 0x10000, 0xFFFFFFFF},
      {kErrpinPeriod, "ERRPIN_PERIOD", kPowerOn, true, kRW, 0x400, 0xFFFFFFFF},
      {kFaultIrqEn, "FAULT_IRQ_EN", kPowerOn, true, kRW, 0, 0x3},
      {kFaultStatus, "FAULT_STATUS", kPowerOn, false, kW1C, 0, kFaultMask},
      {kFaultAck, "FAULT_ACK", kPowerOn, false, kWO, 0, 0},
      {kFaultFirst, "FAULT_FIRST", kPowerOn, false, kRO, 0, kFaultMask},
      {kAlarmCount, "ALARM_COUNT", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kRollbackCount, "ROLLBACK_COUNT", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kCorrCount, "CORR_COUNT", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kEccAddr, "ECC_ADDR", kPowerOn, false, kRO, 0, 0xFFFFFFF8},
      {kBusErrAddr, "BUS_ERR_ADDR", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kCkptCount, "CKPT_COUNT", kFunctional, false, kRO, 0, 0xFFFFFFFF},
      {kCkptHold, "CKPT_HOLD", kFunctional, false, kRO, 0, 0xFFFFFFFF},
      {kRunCycles, "RUN_CYCLES", kFunctional, false, kRO, 0, 0xFFFFFFFF},
      {kLastRecovery, "LAST_RECOVERY", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kSelftestStatus, "SELFTEST_STATUS", kPowerOn, false, kRO, 0, 0xFFFF0FFF},
      {kSelftestPeriod, "SELFTEST_PERIOD", kPowerOn, true, kRW, 0x10000, 0xFFFFFFFF},
      {kEccInject, "ECC_INJECT", kFunctional, true, kRW, 0, 0x3},
      {kSafeReq, "SAFE_REQ", kPowerOn, false, kWO, 0, 0},
      {kForwardStatus, "FORWARD_STATUS", kPowerOn, false, kRO, 3, 0x73},
      {kForwardCountMain, "FORWARD_COUNT_MAIN", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kForwardCountCheck, "FORWARD_COUNT_CHECK", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
      {kForwardCountThird, "FORWARD_COUNT_THIRD", kPowerOn, false, kRO, 0, 0xFFFFFFFF},
  };
  return table;
}

const RegisterInfo *register_info(uint32_t offset) {
  for (const RegisterInfo &info : register_table())
    if (info.offset == offset) return &info;
  return nullptr;
}

// island

Island::Island(const BuildConfig &build) : build_(build) {
  power_on_reset();
  functional_reset_ = false;
}

Island::~Island() = default;

void Island::configure(const BuildConfig &build) {
  build_ = build;
  config_[kBuild / 4] = build_.build_value();
  restart_recovery();
}

void Island::restart_recovery() {
  recovery_.reset();
  if (!build_.alarm_fatal()) recovery_.reset(new Recovery(config_[kCkptInterval / 4]));
  if (recovery_) recovery_->set_triple(triple_active_);
}

void Island::power_on_reset() {
  for (const RegisterInfo &info : register_table()) config_[info.offset / 4] = info.reset;
  config_[kBuild / 4] = build_.build_value();
  ctrl_ = 0;
  locked_ = lock_armed_ = false;
  reports_ = fault_status_ = clear_mask_ = fault_first_ = 0;
  safe_aggregator_ = safe_watchdog_ = false;
  alarm_count_ = rollback_count_ = corr_count_ = run_cycles_ = 0;
  last_recovery_ = 0;
  triple_active_ = false;
  forward_status_ = 3;
  for (uint32_t &count : forward_count_) count = 0;
  ecc_addr_ = bus_err_addr_ = 0;
  ecc_rank_ = 99;
  bus_err_pending_ = false;
  safe_req_delay_ = 0;
  alarm_pipe_ = 0;
  alarm_now_ = alarm_last_ = false;
  wdg_running_ = wdg_stopped_ = wdg_kick_ = wdg_early_ = false;
  wdg_fault_delay_ = 0;
  react_running_ = ack_now_ = ack_effective_ = false;
  err_pin_ = false;
  err_count_ = 0;
  deferred_.clear();
  init_done_ = false;
  selftest_busy_ = true;
  functional_reset_ = true;
  quiesce_ = false;
  restart_recovery();
}

void Island::functional_reset(bool asserted) {
  bool was = functional_reset_;
  functional_reset_ = asserted;
  quiesce_ = false;
  if (!asserted) {
    if (recovery_) recovery_->set_triple(triple_active_);
    return;
  }

  // A rollback cut short leaves its mark in the power-on domain. An alarm or a first retirement in
  // the quiesce cycle has already reached the recovery model, so it counts as before the reset.
  if (!was && recovery_ && recovery_->rollback_open()) reports_ |= 1u << kFaultRbInterrupted;
  restart_recovery();
  ctrl_ = 0;
  deferred_.clear();
  config_[kScrubInterval / 4] = 0x400;
  config_[kEccInject / 4] = 0;
  run_cycles_ = 0;
  alarm_pipe_ = 0;
  alarm_now_ = alarm_last_ = false;
  selftest_busy_ = true;
}

uint32_t Island::value(uint32_t offset) const {
  switch (offset) {
    case kLock:
      return locked_ ? 1 : 0;
    case kCtrl:
      return ctrl_;
    case kStatus: {
      uint32_t status = (init_done_ ? 1u : 0u) | (run() ? 2u : 0u) | ((config_[kMode / 4] & 1) << 2) |
                        (safe_state() ? 0x20u : 0u) | (selftest_busy_ ? 0x40u : 0u) | (locked_ ? 0x80u : 0u) |
                        (triple_active_ ? 0x100u : 0u);
      if (recovery_ && !functional_reset_) {
        if (recovery_->forward_active()) status |= 0x200u;
        else if (recovery_->in_rollback()) status |= 0x8u;
        if (recovery_->replay_active() && recovery_->phase() == Recovery::kRunning) status |= 0x10u;
      }
      return status;
    }
    case kWdgKick:
    case kFaultAck:
    case kSafeReq:
      return 0;
    case kFaultStatus:
      return fault_status_;
    case kFaultFirst:
      return fault_first_;
    case kAlarmCount:
      return alarm_count_;
    case kRollbackCount:
      return rollback_count_;
    case kCorrCount:
      return corr_count_;
    case kEccAddr:
      return ecc_addr_;
    case kBusErrAddr:
      return bus_err_addr_;
    case kRunCycles:
      return run_cycles_;
    case kCkptCount:
      return recovery_ ? recovery_->checkpoint_count() : 0;
    case kCkptHold:
      return recovery_ ? recovery_->hold_cycles() : 0;
    case kLastRecovery:
      return last_recovery_;
    case kForwardStatus:
      return forward_status_;
    case kForwardCountMain:
    case kForwardCountCheck:
    case kForwardCountThird:
      return forward_count_[(offset - kForwardCountMain) / 4];
    case kSelftestStatus:
      if (selftest_busy_) return 0x4;
      return 0x00010001u | (build_.periodic_selftest && config_[kSelftestPeriod / 4] ? 0x8u : 0u);
    default:
      return offset / 4 < 64 ? config_[offset / 4] : 0;
  }
}

bool Island::read_common(uint32_t offset, uint32_t &data) const {
  data = 0;
  const RegisterInfo *info = (offset & 3) ? nullptr : register_info(offset);
  if (!info) return false;
  if (info->domain == kFunctional && functional_reset_) return false;
  data = value(offset);
  return true;
}

bool Island::apb_read(uint32_t offset, uint32_t &data) const { return read_common(offset, data); }

bool Island::core_read(uint32_t offset, uint32_t &data, int size) const {
  if (size != 2) {
    data = 0;
    return false;
  }
  return read_common(offset, data);
}

bool Island::apb_write(uint32_t offset, uint32_t data, uint8_t strobe) {
  if (strobe != 0xF) {
    lock_armed_ = false;
    return false;
  }
  return write_common(offset, data, true);
}

bool Island::core_write(uint32_t offset, uint32_t data, int size) {
  if (size != 2) return false;
  return write_common(offset, data, false);
}

bool Island::write_common(uint32_t offset, uint32_t data, bool apb) {
  (void)apb;
  const RegisterInfo *info = (offset & 3) ? nullptr : register_info(offset);
  bool armed = lock_armed_;
  lock_armed_ = false;
  if (!info) return false;
  if (info->domain == kFunctional && functional_reset_) return false;
  if (info->access == kRO) return false;
  if (info->locked && locked_) return false;
  // SPLIT cannot be asked for while triple-core mode is in effect, nor together with TRIPLE
  if (offset == kMode && (run() || (data & 3) == 3 || ((data & 1) && triple_active_))) return false;
  if (offset == kCtrl && (data & 1) && !init_done_) return false;
  if (offset == kCkptInterval && (data < 256 || data > 4096)) return false;
  if (offset == kBusTimeout && data < 16) return false;

  switch (offset) {
    case kLock:
      if (!locked_ && data == kLockKey1) lock_armed_ = true;
      if (!locked_ && armed && data == kLockKey2) deferred_.push_back({kLock, 1});
      return true;
    case kFaultStatus:
      clear_mask_ |= data & kFaultMask;
      return true;
    case kFaultAck:
      ack_now_ = true;
      return true;
    case kWdgKick:
      if (data == kKickKey) wdg_kick_ = true;
      return true;
    case kSafeReq:
      if (data == kSafeReqKey) safe_req_delay_ = 2;
      return true;
    default:
      deferred_.push_back({offset, data});
      return true;
  }
}

void Island::window_write() {
  if (config_[kEccInject / 4]) deferred_.push_back({kEccInject, 0});
}

void Island::apply(uint32_t offset, uint32_t data) {
  const RegisterInfo *info = register_info(offset);
  switch (offset) {
    case kLock:
      locked_ = true;
      break;
    case kCtrl:
      ctrl_ = (ctrl_ & 1) | (data & 3);
      break;
    case kMode:
      config_[kMode / 4] = (build_.split ? (data & 1) : 0) | (build_.triple_built() ? (data & 2) : 0);
      break;
    default:
      config_[offset / 4] = data & info->mask;
  }
}

void Island::ecc_report(uint32_t address, int source) {
  report(source);
  int rank = source == kFaultTcmUncorr ? 0 : 1;
  if (rank < ecc_rank_) {
    ecc_rank_ = rank;
    ecc_given_ = address & ~7u;
  }
}

void Island::divergence(unsigned age) {
  alarm_pipe_ |= 1u << (4 - age);
  if (recovery_) recovery_->divergence(cycle_ - age);
}

// the recovery model decides which third-core alarms are reported
void Island::third_divergence(unsigned age) {
  if (recovery_ && triple_active_) recovery_->third_divergence(cycle_ - age);
}

bool Island::fault_irq() const {
  uint32_t enable = config_[kFaultIrqEn / 4];
  bool corrected = (fault_status_ & class_mask(kClassCorrected)) && (enable & 1);
  bool recovered = (fault_status_ & kRecoveredSources) && (enable & 2);
  return corrected || recovered;
}

void Island::tick() {
  uint32_t reports = reports_;
  reports_ = 0;
  bool safe_before = safe_state();

  // alarm seen this cycle
  if (alarm_now_ && !alarm_last_) {
    reports |= 1u << kFaultAlarm;
    if (build_.alarm_fatal()) reports |= 1u << kFaultAlarmFatal;
  }
  alarm_last_ = alarm_now_;

  // rollback path
  if (recovery_ && !functional_reset_) {
    recovery_->set_interval(config_[kCkptInterval / 4]);
    recovery_->close(cycle_);
    uint32_t recovery_reports = recovery_->take_reports(cycle_);
    if (quiesce_) recovery_reports &= ~kFunctionalSources;
    if (recovery_reports & kRecoveredSources) last_recovery_ = uint32_t(recovery_->last_recovery());
    reports |= recovery_reports;

    // FORWARD_STATUS and the forward counters load with the reports of the recovery
    bool kept = !quiesce_;
    for (int minority : recovery_->take_forward_events(cycle_, false)) {
      if (!kept || minority < 0 || minority > 2) continue;
      forward_status_ = (forward_status_ & ~3u) | uint32_t(minority);
      if (forward_count_[minority] != 0xFFFFFFFFu) forward_count_[minority]++;
    }
    for (int reason : recovery_->take_forward_events(cycle_, true))
      if (kept) forward_status_ = (forward_status_ & 3u) | (uint32_t(reason) & 7) << 4;
  }

  // Filter ahead of the reaction timer, so that an ignored RECOVERED report does not start it.
  bool ignored = functional_reset_ || quiesce_;
  if (ignored) reports &= ~kFunctionalSources;

  // report addresses, loaded only with a report that is kept
  if (ecc_rank_ < 99 && !ignored) ecc_addr_ = ecc_given_;
  if (bus_err_pending_ && !ignored) bus_err_addr_ = bus_err_given_;
  ecc_rank_ = 99;
  bus_err_pending_ = false;

  // safe state request, two cycles after the write
  if (safe_req_delay_ == 1) reports |= 1u << kFaultSafeReq;
  if (safe_req_delay_) safe_req_delay_--;

  // watchdog
  bool wdg_fault = false;
  bool running = (config_[kWdgCtrl / 4] & 1) && run();
  if (!running) {
    wdg_running_ = false;
    wdg_kick_ = false;
  } else if (!wdg_stopped_) {
    if (!wdg_running_) {
      wdg_running_ = true;
      wdg_start_ = cycle_;
    }
    uint64_t elapsed = cycle_ + 1 - wdg_start_;
    uint64_t minimum = config_[kWdgMin / 4], maximum = config_[kWdgMax / 4];
    if (wdg_early_) wdg_fault = true;
    wdg_early_ = false;

    // a kick is seen by the watchdog in the cycle after its write, like the count restart
    if (wdg_kick_ && !wdg_fault) {
      if (elapsed < minimum)
        wdg_early_ = true;
      else if (elapsed <= maximum)
        wdg_start_ = cycle_ + 1;
    }
    if (!wdg_fault && !wdg_early_ && wdg_start_ + maximum == cycle_) wdg_fault = true;
    if (wdg_fault) wdg_stopped_ = true;
  }
  wdg_kick_ = false;
  if (wdg_fault_delay_ == 1) reports |= 1u << kFaultWatchdog;
  if (wdg_fault_delay_) wdg_fault_delay_--;

  // reaction timer
  if (ack_effective_ && react_running_) react_running_ = false;
  if (react_running_ && cycle_ == react_deadline_ + 1) {
    reports |= 1u << kFaultReaction;
    react_running_ = false;
  }
  if (reports & kRecoveredSources) {
    if (!react_running_ || ack_effective_) {
      react_running_ = true;
      uint32_t timeout = config_[kReactTimeout / 4] ? config_[kReactTimeout / 4] : 1;
      react_deadline_ = cycle_ + timeout;
    }
  }
  ack_effective_ = ack_now_;
  ack_now_ = false;

  // aggregator
  uint32_t fatal = class_mask(kClassFatal);
  bool was_safe = safe_aggregator_;
  fault_status_ = (fault_status_ & ~clear_mask_) | reports;
  clear_mask_ = 0;
  for (int source : {kFaultAlarm, kFaultAlarmThird})
    if ((reports & (1u << source)) && alarm_count_ != 0xFFFFFFFFu) alarm_count_++;
  if ((reports & ((1u << kFaultTcmCorr) | (1u << kFaultLogCorr))) && corr_count_ != 0xFFFFFFFFu) corr_count_++;
  if ((reports & (1u << kFaultRecovered)) && rollback_count_ != 0xFFFFFFFFu) rollback_count_++;
  if (!safe_aggregator_ && (reports & fatal)) {
    safe_aggregator_ = true;
    if (!fault_first_) fault_first_ = reports & fatal;
  }

  // error pin, with the level of the next cycle
  if (was_safe) {
    err_pin_ = false;
  } else if (run()) {
    uint32_t period = config_[kErrpinPeriod / 4] ? config_[kErrpinPeriod / 4] : 1;
    if (++err_count_ >= period) {
      err_pin_ = !err_pin_;
      err_count_ = 0;
    }
  } else {
    err_count_ = 0;
  }

  if (run()) run_cycles_++;

  if (wdg_fault) {
    safe_watchdog_ = true;
    wdg_fault_delay_ = 1;
  }

  // the mode in effect follows MODE.TRIPLE through the cycles of a functional reset, before this
  // cycle's write
  if (functional_reset_) triple_active_ = build_.triple_built() && (config_[kMode / 4] & 2);
  for (const auto &write : deferred_) apply(write.first, write.second);
  deferred_.clear();
  quiesce_ = false;
  cycle_++;
  if (!safe_before && safe_state()) safe_state_cycle_ = cycle_;

  // alarm of the new cycle
  alarm_pipe_ >>= 1;
  alarm_now_ = alarm_pipe_ & 1;
  if (alarm_now_ && !alarm_last_) alarm_cycle_ = cycle_;
}

// recovery

Recovery::Recovery(uint32_t interval, bool rollback, uint32_t serial_bits)
    : interval_(interval), rollback_build_(rollback), serial_mask_((1u << serial_bits) - 1) {
  buffers_[0].valid = true;
  buffers_[0].step = 0;
  buffers_[0].serial = 0;
  newest_ = 0;
}

void Recovery::violation(uint64_t cycle, const std::string &text) {
  char prefix[48];
  snprintf(prefix, sizeof prefix, "cycle %lu: ", (unsigned long)cycle);
  violations_.push_back(prefix + text);
}

void Recovery::report(uint64_t cycle, int source) {
  fault_status_ |= 1u << source;
  reports_.push_back({cycle, 1u << source});
}

uint32_t Recovery::take_reports(uint64_t cycle) {
  uint32_t bits = 0;
  size_t kept = 0;
  for (size_t i = 0; i < reports_.size(); i++) {
    if (reports_[i].first <= cycle)
      bits |= reports_[i].second;
    else
      reports_[kept++] = reports_[i];
  }
  reports_.resize(kept);
  return bits;
}

// rule 1 window, rule 2 limit, rules 3 to 6 storage, rules 7 to 10 mismatch
void Recovery::escalate(uint64_t cycle, int rule, const std::string &reason) {
  if (!escalations_.empty()) return;
  escalations_.push_back({rule, cycle, reason});
  report(cycle, kFaultEscalated);
  if (rule == 1) report(cycle, kFaultRbWindow);
  if (rule == 2) report(cycle, kFaultRbLimit);
  if (rule >= 3 && rule <= 6) report(cycle, kFaultLogUncorr);
  if (rule >= 7) report(cycle, kFaultRbMismatch);
  replay_ = false;
  deciding_ = forward_ = forward_active_ = false;

  // The unwind stops where it stands. The entries presented to the DTCM before the escalation cycle
  // are written, entry k from three cycles after its read, and no later one. Bank waits can hold
  // the unwind back, so after rule 2 any smaller count fits as well. An alarm in the window comes
  // after the resume, when the unwind is over, and rule 3 keeps the count that the alarm set.
  if (in_rollback() && rule != 1 && rule != 3 && !rollbacks_.empty()) {
    RollbackResult &rollback = rollbacks_.back();
    uint64_t first = phase_ == kRestoring ? unwind_start(rollback) + kUnwindWriteDelay : ~0ull;
    uint64_t presented = cycle > first ? cycle - first : 0;
    size_t done = rollback.restart ? rollback.forward_entries : 0;
    rollback.applied_max = std::min<uint64_t>(rollback.unwound.size(), done + presented);
    rollback.applied_min = rule == 2 ? done : rollback.applied_max;
  }
  phase_ = kFailed;
}

bool Recovery::recordable(const Event &event) const {
  return event.kind == kInterrupt || (event.kind == kDebug && event.cause == 3) || event.input_read;
}

// After the resume the main core waits for an outside event, which the controller does not count:
// a device access past its compare and checkpoint wait until its response reaches the core, and
// a wfi once replay is over.
bool Recovery::outside_wait(uint64_t cycle) const {
  if (phase_ != kRestoring) return false;
  if (wfi_cycle_ == cycle && !replay_) return true;
  if (!presented_ || returned_ || !rollback_build_ || cycle < present_cycle_ + 4) return false;
  return !tap_pending_ && buffers_[newest_].step == present_step_;
}

bool Recovery::device_waiting(uint64_t cycle) const {
  if (!presented_ || committed_ || !rollback_build_ || cycle < present_cycle_ + 4) return false;
  return tap_pending_ || buffers_[newest_].step != next_step_;
}

void Recovery::advance(uint64_t cycle) {
  while (now_ < cycle) {
    close(now_);
    now_++;
    if (phase_ == kFailed) continue;

    // compared events reach the shadow and the recorder four cycles after retirement
    while (!pending_.empty() && pending_.front().cycle + 4 <= now_) {
      Pending pending = pending_.front();
      pending_.pop_front();
      verify(now_, pending);
    }

    if (replay_error_at_ == now_) escalate(now_, 4, "uncorrectable replay entry");
    bool third_now = third_alarm_at_ == now_;
    if (third_now) third_alarm_at_ = ~0ull;
    if (alarm_at_ == now_ && third_now && triple_ && !deciding_)
      both_alarms(now_);
    else {
      if (third_now) third_alarm(now_);
      if (alarm_at_ == now_ && phase_ != kFailed) alarm(now_);
    }
    if (phase_ == kFailed) continue;

    // forward sequence
    if (deciding_ && now_ == forward_alarm_ + 2) decide_forward(now_);
    if (forward_ && now_ == forward_restore_) restore_forward(now_);
    if (phase_ == kFailed) continue;
    if (forward_ && forward_restore_ != ~0ull && now_ == forward_restore_ + kSignatureCheck) check_signature(now_);
    if (forward_ && forward_restore_ != ~0ull && now_ == forward_restore_ + kPointValidation) validate_point(now_);
    if (phase_ == kFailed) continue;

    if (tap_pending_ && tap_cycle_ + 4 == now_ && alarm_at_ > now_) validate(now_);

    // a request reaches its boundary within the freeze limit, counted from a validation it waits for
    uint64_t since = std::max(cause_cycle_, tap_pending_ ? now_ : last_validation_);
    if (phase_ == kRunning && causes_ && !tap_pending_ && now_ > since + kServeSlack) {
      violation(now_, "checkpoint request not served by a boundary");
      causes_ = 0;
    }

    if (device_waiting(now_) && last_hold_cycle_ != now_) {
      last_hold_cycle_ = now_;
      hold_cycles_++;
    }

    if (!cy_inhibit_) mcycle_++;
  }
}

// the rollback limit, once every input of the cycle is known
void Recovery::close(uint64_t cycle) {
  advance(cycle);
  if (cycle < closed_) return;
  closed_ = cycle + 1;
  if (phase_ == kFailed) return;
  prefetch(cycle);
  if (outside_wait(cycle)) outside_wait_++;
  if (in_rollback() && cycle - rollback_start_ - outside_wait_ > 400)
    escalate(cycle, 2, "rollback not complete after 400 counted cycles");
}

void Recovery::verify(uint64_t cycle, const Pending &pending) {
  (void)cycle;
  if (pending.cycle >= first_fail_) return;
  const Event &event = pending.event;
  verified_next_ = event.step + 1;
  if (!pending.recordable) return;
  ReplayEntry entry;
  entry.step = event.step;
  entry.kind = event.input_read ? kRetire : event.kind;
  entry.cause = event.cause;
  entry.csr = event.csr;
  entry.value = event.value;
  replay_log_.push_back(entry);
}

void Recovery::read_replay_entry(uint64_t cycle, size_t index) {
  int flipped = replay_log_[index].flipped;
  if (flipped == 1) report(cycle + kReplayCheckDelay, kFaultLogCorr);
  if (flipped >= 2 && replay_error_at_ == ~0ull) replay_error_at_ = cycle + kReplayCheckDelay;
}

// The replayer reads the first two entries in the rewind cycle and the next, and every later entry
// in a cycle that finds at most one entry in the queue, counting the one read in the cycle before.
// A read lands in the queue two cycles later. The oldest queued entry moves to the slot of its kind
// when that slot is empty or its entry is consumed in this cycle, and the second one likewise when
// the oldest is of the other kind. Entries are consumed in log order, so a slot holding an entry
// below the cursor is free.
void Recovery::prefetch(uint64_t cycle) {
  if (phase_ != kRestoring && phase_ != kRunning) return;
  if (cycle < arm_at_ || arm_at_ == ~0ull) return;
  if (cycle == arm_at_) {
    fetch_queue_.clear();
    read_slot_ = event_slot_ = fetch_pending_ = kNone;
    if (replay_ && fetch_next_ < replay_end_) {
      read_replay_entry(cycle, fetch_next_);
      fetch_pending_ = fetch_next_++;
    }
    return;
  }
  if (!replay_) {
    fetch_queue_.clear();
    read_slot_ = event_slot_ = fetch_pending_ = kNone;
    return;
  }

  auto is_read = [&](size_t index) { return replay_log_[index].kind == kRetire; };
  if (read_slot_ != kNone && read_slot_ < replay_cursor_) read_slot_ = kNone;
  if (event_slot_ != kNone && event_slot_ < replay_cursor_) event_slot_ = kNone;
  size_t queued = fetch_queue_.size();
  bool room = queued + (fetch_pending_ != kNone ? 1 : 0) <= 1;

  std::deque<size_t> kept;
  bool first_read = queued && is_read(fetch_queue_[0]);
  for (size_t place = 0; place < queued; place++) {
    size_t index = fetch_queue_[place];
    size_t &slot = is_read(index) ? read_slot_ : event_slot_;
    if ((place == 0 || is_read(index) != first_read) && slot == kNone)
      slot = index;
    else
      kept.push_back(index);
  }

  if (fetch_pending_ != kNone) kept.push_back(fetch_pending_);
  fetch_queue_ = kept;
  fetch_pending_ = kNone;
  if (room && fetch_next_ < replay_end_) {
    read_replay_entry(cycle, fetch_next_);
    fetch_pending_ = fetch_next_++;
  }
}

void Recovery::retire(uint64_t cycle, const Event &event) {
  advance(cycle);
  if (phase_ == kFailed || fatal_) return;
  if (phase_ != kHalting) {
    main_retires_.push_back(cycle);
    while (main_retires_.size() > 8) main_retires_.pop_front();
  }

  // events of the halted core before its flush are discarded with it
  if (phase_ == kHalting) return;

  // the first retirement after the resume completes the rollback
  if (phase_ == kRestoring) {
    phase_ = kRunning;
    open_ = false;
    if (causes_) cause_cycle_ = cycle;
    RollbackResult &rollback = rollbacks_.back();
    if (!forward_) rollback_count_++;
    rollback.first_retire_cycle = cycle;
    rollback.recovery_cycles = cycle - rollback.alarm_cycle - outside_wait_;
    last_recovery_ = rollback.recovery_cycles;
    if (record_armed_ && !(event.device && answered_)) {
      escalate(cycle, 10, "first event after the resume is not the recorded device access");
      return;
    }
    if (forward_) {
      forward_ = forward_active_ = false;
      report(cycle + 1, kFaultForward);
      minority_events_.push_back({cycle + 1, rollback.minority});
      if (forward_count_[rollback.minority] != 0xFFFFFFFFu) forward_count_[rollback.minority]++;
    } else {
      report(cycle + 1, kFaultRecovered);
    }
  }
  if (record_armed_ && event.device) record_armed_ = false;
  if (record_armed_ && event.kind != kRetire) {
    escalate(cycle, 10, "trap entry while the gate record is armed");
    return;
  }

  if (event.step != next_step_) violation(cycle, "step count out of order");
  next_step_ = event.step + 1;
  // older instructions may still retire after the access is presented, but no trap is entered
  if (presented_ && !event.device && (event.kind == kInterrupt || event.kind == kDebug))
    violation(cycle, "trap entry while a device access is presented");
  if (event.device) {
    presented_ = false;
    committed_ = false;
    answered_ = false;
  }
  if (held_ && event.kind != kRetire) violation(cycle, "trap entry during a checkpoint freeze");
  if (event.store && !performed_stores_) store(cycle, 0, 0);

  bool record = false;
  if (replay_) {
    ReplayEntry entry;
    bool have = replay_next(entry);
    if (have && entry.step < event.step) {
      escalate(cycle, entry.kind == kRetire ? 7 : 8, "recorded event passed without being taken");
      return;
    }
    if (event.input_read) {
      if (!have || entry.kind != kRetire || entry.step != event.step || entry.csr != event.csr) {
        escalate(cycle, 7, "input read with no matching replay entry");
        return;
      }
      if (entry.value != event.value) violation(cycle, "replayed input read returned a value other than the record");
      if (entry.csr == 0xC00 || entry.csr == 0xB00) mcycle_ = entry.value;
      replay_cursor_++;
    } else if (event.kind == kInterrupt || event.kind == kDebug) {
      bool synchronous = event.kind == kDebug && event.cause != 3;
      if (!synchronous) {
        if (!have || entry.kind != event.kind || entry.step != event.step || entry.cause != event.cause) {
          escalate(cycle, 8, "trap entry that replay did not present");
          return;
        }
        replay_cursor_++;
      }
    } else if (have && entry.step == event.step) {
      escalate(cycle, entry.kind == kRetire ? 7 : 8, "core retired past a recorded event at its step count");
      return;
    }
    if (phase_ == kFailed) return;
    if (event.step + 1 >= horizon_) {
      replay_ = false;
      if (replay_cursor_ != replay_end_) {
        escalate(cycle, 9, "replay reached the horizon with entries left");
        return;
      }
      raise(cycle, kCauseHorizon);
    }
  } else {
    record = recordable(event);
    if (record) {
      if (reserved_ >= 64) violation(cycle, "recordable event with a full replay log");
      reserved_++;
      if (reserved_ >= 62) raise(cycle, kCauseReplay);
    }
    if (event.input_read && (event.csr == 0xC00 || event.csr == 0xB00)) mcycle_ = event.value;
  }

  if (event.kind == kRetire && ++retired_since_validation_ >= interval_) raise(cycle, kCauseInterval);
  pending_.push_back({cycle, event, record});
}

void Recovery::raise(uint64_t cycle, Cause cause) {
  if (!causes_) cause_cycle_ = cycle;
  causes_ |= 1u << cause;
}

void Recovery::store(uint64_t cycle, uint32_t address, uint64_t old_data) {
  advance(cycle);
  if (undo_live() >= 256) violation(cycle, "store performed with a full undo log");
  undo_.push_back({address, old_data, 0, cycle});
  if (undo_live() >= 254) raise(cycle, kCauseUndo);
}

void Recovery::request(uint64_t cycle, Cause cause) {
  advance(cycle);
  raise(cycle, cause);
}

void Recovery::hold(uint64_t cycle) {
  advance(cycle);
  if (!held_) held_from_ = cycle;
  held_ = true;
  if (last_hold_cycle_ != cycle) {
    last_hold_cycle_ = cycle;
    hold_cycles_++;
  }
}

void Recovery::tap(uint64_t cycle, uint64_t step, uint64_t mcycle) {
  advance(cycle);

  // A tap in the alarm cycle was decided before the halt. Outputs of earlier cycles have failed,
  // so it is never validated.
  if (phase_ == kHalting && cycle == rollback_start_) {
    held_ = false;
    return;
  }
  if (phase_ == kHalting) violation(cycle, "checkpoint tap during a rollback");
  if (tap_pending_) violation(cycle, "boundary while a tapped checkpoint awaits validation");

  // a boundary at the newest checkpoint still presents its tap, which is discarded
  if (!tap_pending_ && step == buffers_[newest_].step && buffers_[newest_].valid) {
    if (held_ && cycle - held_from_ + 1 > 8) violation(cycle, "checkpoint freeze longer than 8 cycles");
    reuse(cycle, step);
    return;
  }
  if (step != next_step_) violation(cycle, "tap away from the next step count");
  tapped_ = Buffer();
  tapped_.step = step;
  tapped_.serial = (serial_ + 1) & serial_mask_;
  serial_ = tapped_.serial;
  tapped_.undo_position = undo_.size();
  tapped_.mcycle = mcycle;
  tap_pending_ = true;
  tap_cycle_ = cycle;
  causes_ = 0;
  if (held_ && cycle - held_from_ + 1 > 8) violation(cycle, "checkpoint freeze longer than 8 cycles");
  held_ = false;
}

void Recovery::reuse(uint64_t cycle, uint64_t step) {
  advance(cycle);
  if (tap_pending_) violation(cycle, "reuse while a tapped checkpoint awaits validation");
  if (step != buffers_[newest_].step) violation(cycle, "reuse away from the newest checkpoint");
  causes_ = 0;
  held_ = false;
}

void Recovery::validate(uint64_t cycle) {
  tap_pending_ = false;
  int target = 1 - newest_;
  Buffer buffer = tapped_;
  buffer.valid = true;
  buffer.replay_position = replay_log_.size();
  for (size_t i = replay_freed_; i < replay_log_.size(); i++)
    if (replay_log_[i].step >= buffer.step) {
      buffer.replay_position = i;
      break;
    }
  buffers_[target] = buffer;
  newest_ = target;
  undo_freed_ = std::max(undo_freed_, buffer.undo_position);
  size_t freed = buffer.replay_position - replay_freed_;
  replay_freed_ = buffer.replay_position;
  reserved_ = reserved_ >= freed ? reserved_ - freed : 0;
  retired_since_validation_ = 0;
  causes_ &= ~(1u << kCauseInterval);
  checkpoint_count_++;
  last_validation_ = cycle;
  if (record_.exists && record_.tag != buffer.serial && !record_.outstanding) retire_record();
  if (record_.exists && record_.tag != buffer.serial && record_.outstanding) record_retire_on_response_ = true;
  if (window_ && buffer.step >= horizon_) window_ = false;
}

// triple-core mode

void Recovery::vote(uint64_t cycle, const Vote &result) {
  votes_[cycle] = result;
  while (votes_.size() > 32) votes_.erase(votes_.begin());
}

void Recovery::third_divergence(uint64_t cycle) {
  advance(cycle);
  if (!triple_) return;
  if (third_alarm_at_ == ~0ull || third_alarm_at_ < now_) third_alarm_at_ = cycle + 2;
}

void Recovery::core_retire(int core, uint64_t cycle, uint64_t step) {
  if (core < 1 || core > 2) return;
  core_events_[core].push_back({cycle, step});
  while (core_events_[core].size() > 16) core_events_[core].pop_front();
}

std::vector<int> Recovery::take_forward_events(uint64_t cycle, bool fallback) {
  std::vector<std::pair<uint64_t, int>> &events = fallback ? fallback_events_ : minority_events_;
  std::vector<int> taken;
  size_t kept = 0;
  for (size_t i = 0; i < events.size(); i++) {
    if (events[i].first <= cycle)
      taken.push_back(events[i].second);
    else
      events[kept++] = events[i];
  }
  events.resize(kept);
  return taken;
}

// A third-core alarm in the two cycles after a main/checker alarm belongs to its vote and is not
// reported. Any other starts the sequence, or inside the recovery window escalates.
void Recovery::third_alarm(uint64_t cycle) {
  if (!triple_ || phase_ == kFailed || fatal_) return;
  if (deciding_ && !rollbacks_.back().third_alarm && cycle <= forward_alarm_ + 2) return;
  report(cycle, kFaultAlarmThird);
  if (window_ || in_rollback()) {
    escalate(cycle, 1, "third-core alarm inside the recovery window");
    return;
  }
  begin_forward(cycle, true);
}

// both alarms in one cycle: a plain rollback, fallback 2
void Recovery::both_alarms(uint64_t cycle) {
  fault_status_ |= 1u << kFaultAlarm;
  report(cycle, kFaultAlarmThird);
  if (window_ || in_rollback()) {
    escalate(cycle, 1, "alarms inside the recovery window");
    return;
  }
  start_rollback(cycle);
  RollbackResult &rollback = rollbacks_.back();
  rollback.triple = true;
  rollback.fallback = kFallbackBothAlarms;
  rollback.fallback_cycle = cycle;
  fallback_events_.push_back({cycle + 1, kFallbackBothAlarms});
}

// Rollback step 1 is taken, the donor candidate is frozen and the target and horizon are latched for a
// fallback. Nothing is unwound until the decision.
void Recovery::begin_forward(uint64_t cycle, bool third) {
  open_ = true;
  while (!pending_.empty()) {
    if (pending_.back().recordable && reserved_) reserved_--;
    pending_.pop_back();
  }
  tap_pending_ = false;
  held_ = false;
  causes_ = 0;
  presented_ = false;
  committed_ = false;
  if (record_.outstanding) record_.before_rollback = true;
  answered_ = false;
  outside_wait_ = 0;
  wfi_cycle_ = ~0ull;

  // a main/checker alarm still due after a third-core alarm belongs to the decision
  if (!third) {
    first_fail_ = ~0ull;
    alarm_at_ = ~0ull;
  }
  rollback_start_ = cycle;
  window_ = true;
  replay_ = false;
  record_armed_ = false;
  arm_at_ = ~0ull;
  forward_restore_ = ~0ull;
  signature_fail_ = false;

  RollbackResult result;
  result.alarm_cycle = cycle;
  result.target_step = buffers_[newest_].step;
  result.target_serial = buffers_[newest_].serial;
  result.horizon = std::max(verified_next_, buffers_[newest_].step);
  result.triple = true;
  result.third_alarm = third;
  result.recovery_cycle = third ? cycle - 2 : cycle - 4;
  rollbacks_.push_back(result);
  deciding_ = true;
  forward_active_ = true;
  forward_alarm_ = cycle;
  if (phase_ != kFailed) phase_ = kHalting;
}

// The decision in T+2: the vote on the divergent cycle after a main/checker alarm, the third core
// after a third-core alarm, and for an outvoted main core the test of its DTCM writes. The recovery
// point is the donor's state after the event on its retire port in the freeze cycle.
void Recovery::decide_forward(uint64_t cycle) {
  RollbackResult &rollback = rollbacks_.back();
  uint64_t alarm = rollback.alarm_cycle;
  int minority = kMinorityThird;
  if (!rollback.third_alarm) {
    auto found = votes_.find(alarm);
    Vote vote = found == votes_.end() ? Vote() : found->second;
    if (vote.check && !vote.main) {
      minority = kMinorityMain;
    } else if (vote.main && !vote.check) {
      minority = kMinorityChecker;
    } else {
      fallback(cycle, vote.split ? kFallbackSplit : kFallbackNoMajority);
      return;
    }
  }
  int donor = rollback.third_alarm ? kMinorityChecker : kMinorityThird;
  bool shown = false;
  uint64_t step = 0;
  for (const auto &event : core_events_[donor])
    if (event.first <= alarm) {
      step = event.second + 1;
      shown = event.first == alarm;
    }

  // entries appended up to C-1 belong to instructions at or before P, one appended in C when the
  // main core retired in C-1, and one appended in C+1 when the donor shows its event
  uint64_t c = rollback.recovery_cycle;
  bool main_before = std::find(main_retires_.begin(), main_retires_.end(), c - 1) != main_retires_.end();
  size_t position = undo_.size();
  bool at_c = false, at_c1 = false;
  for (size_t i = undo_freed_; i < undo_.size(); i++) {
    if (undo_[i].cycle >= c && position == undo_.size()) position = i;
    at_c |= undo_[i].cycle == c;
    at_c1 |= undo_[i].cycle == c + 1;
  }
  bool counted_c = at_c && main_before, counted_c1 = at_c1 && shown;
  position += (counted_c ? 1 : 0) + (counted_c1 ? 1 : 0);
  position = std::min(position, undo_.size());
  if (minority == kMinorityMain && (counted_c || counted_c1)) {
    fallback(cycle, kFallbackDtcmWrite);
    return;
  }

  deciding_ = false;
  forward_ = true;
  rollback.forward = true;
  rollback.minority = minority;
  rollback.point_step = step;
  rollback.point_reused = buffers_[newest_].valid && step == buffers_[newest_].step;
  rollback.point_undo = rollback.point_reused ? buffers_[newest_].undo_position : std::max(position, undo_freed_);
  point_ = Buffer();
  if (!rollback.point_reused) {
    point_.step = step;
    point_.serial = (serial_ + 1) & serial_mask_;
    serial_ = point_.serial;
    point_.undo_position = rollback.point_undo;
  }
  next_step_ = step;
  verified_next_ = step;
  retired_since_validation_ = 0;
  if (phase_ == kRestoring) forward_restore_ = rollback.flush_cycle + kUnwindDelay;
}

// a forward recovery that falls back becomes a rollback to the target latched in T
void Recovery::fallback(uint64_t cycle, int reason) {
  RollbackResult forward = rollbacks_.back();
  rollbacks_.pop_back();
  deciding_ = forward_ = forward_active_ = false;
  phase_ = kRunning;
  window_ = false;
  uint64_t flush_cycle = forward.flush_cycle;
  start_rollback(forward.alarm_cycle);
  RollbackResult &rollback = rollbacks_.back();
  rollback.triple = true;
  rollback.third_alarm = forward.third_alarm;
  rollback.recovery_cycle = forward.recovery_cycle;
  rollback.fallback = reason;
  rollback.fallback_cycle = cycle;
  fallback_events_.push_back({cycle + 1, reason});

  // the flush may already have come, and its unwind and restore follow the rollback's timing
  if (flush_cycle) {
    phase_ = kHalting;
    flush(flush_cycle);
  }
}

// S: the unwind down to P's position and the restore of P's words
void Recovery::restore_forward(uint64_t cycle) {
  RollbackResult &rollback = rollbacks_.back();
  size_t position = std::min(rollback.point_undo, undo_.size());
  rollback.unwound.clear();
  for (size_t i = undo_.size(); i > position; i--) rollback.unwound.push_back(undo_[i - 1]);
  undo_.resize(position);
  undo_mark_ = undo_.size();
  rollback.applied_min = rollback.applied_max = rollback.unwound.size();
  for (size_t i = 0; i < rollback.unwound.size(); i++)
    if (rollback.unwound[i].flipped >= 2) {
      rollback.applied_min = rollback.applied_max = i;
      break;
    }
  record_armed_ = rollback.point_reused && record_.exists && record_.tag == buffers_[newest_].serial;
  rollback.record_armed = record_armed_;
  schedule_checks(cycle - kUnwindDelay, rollback.point_reused ? buffers_[newest_] : point_);
}

// S+64: the restored cores' signatures against the fold of the restore words
void Recovery::check_signature(uint64_t cycle) {
  if (!signature_fail_) return;
  RollbackResult &rollback = rollbacks_.back();
  forward_ = forward_active_ = false;
  rollback.forward = false;
  rollback.minority = -1;
  rollback.fallback = kFallbackSignature;
  rollback.fallback_cycle = cycle;
  fallback_events_.push_back({cycle + 1, kFallbackSignature});

  // the rollback unwinds on from P's position to the target's and restores the target from S+65
  const Buffer &target = buffers_[newest_];
  rollback.forward_entries = rollback.unwound.size();
  for (size_t i = undo_.size(); i > target.undo_position; i--) rollback.unwound.push_back(undo_[i - 1]);
  undo_.resize(std::min(undo_.size(), target.undo_position));
  undo_mark_ = undo_.size();
  rollback.restart = cycle + 1;
  rollback.applied_min = rollback.applied_max = rollback.unwound.size();
  for (size_t i = rollback.forward_entries; i < rollback.unwound.size(); i++)
    if (rollback.unwound[i].flipped >= 2) {
      rollback.applied_min = rollback.applied_max = i;
      break;
    }
  for (size_t i = target.replay_position; i < replay_log_.size(); i++) rollback.to_replay.push_back(replay_log_[i]);
  horizon_ = rollback.horizon;
  replay_cursor_ = target.replay_position;
  replay_end_ = replay_log_.size();
  fetch_next_ = target.replay_position;
  fetch_pending_ = read_slot_ = event_slot_ = kNone;
  fetch_queue_.clear();
  replay_error_at_ = ~0ull;
  replay_ = target.step < horizon_;
  rollback.replay = replay_;
  record_armed_ = record_.exists && record_.tag == target.serial;
  rollback.record_armed = record_armed_;
  mcycle_ = target.mcycle;
  next_step_ = target.step;
  verified_next_ = target.step;
  schedule_checks(rollback.flush_cycle, target);
}

// S+65: P becomes the newest checkpoint without counting, unless it reused that checkpoint
void Recovery::validate_point(uint64_t cycle) {
  RollbackResult &rollback = rollbacks_.back();
  if (!rollback.point_reused) {
    int target = 1 - newest_;
    Buffer buffer = point_;
    buffer.valid = true;
    buffer.replay_position = replay_log_.size();
    buffers_[target] = buffer;
    newest_ = target;
    undo_freed_ = std::max(undo_freed_, std::min(buffer.undo_position, undo_.size()));
    size_t freed = buffer.replay_position - replay_freed_;
    replay_freed_ = buffer.replay_position;
    reserved_ = reserved_ >= freed ? reserved_ - freed : 0;
    causes_ &= ~(1u << kCauseInterval);
    last_validation_ = cycle;
    if (record_.exists) retire_record();
  }
  retired_since_validation_ = 0;
  horizon_ = rollback.point_step;
  replay_cursor_ = replay_end_ = fetch_next_ = replay_log_.size();
}

void Recovery::present(uint64_t cycle, const Request &request) {
  advance(cycle);
  if (phase_ == kHalting || phase_ == kFailed) return;
  returned_ = false;
  if (record_armed_) {
    answered_ = false;
    if (!(request == record_.request)) {
      escalate(cycle, 10, "device access differs from the armed record");
      return;
    }
    answered_ = true;
    presented_ = true;
    committed_ = true;
    present_cycle_ = cycle;
    present_request_ = request;
    present_step_ = next_step_;
    return;
  }
  presented_ = true;
  committed_ = false;
  present_cycle_ = cycle;
  present_request_ = request;
  present_step_ = next_step_;
  if (rollback_build_ && !(buffers_[newest_].step == present_step_ && !tap_pending_)) raise(cycle, kCauseDevice);
}

bool Recovery::can_commit(uint64_t cycle) const {
  if (!presented_ || committed_ || safe_state() || phase_ == kHalting) return false;
  if (cycle < present_cycle_ + 4 || alarm_at_ <= cycle) return false;
  if (record_.exists && record_.outstanding && record_.before_rollback) return false;
  if (!rollback_build_) return true;
  // the access blocks every later retirement, so the next step count is its own once older ones retired
  return !tap_pending_ && buffers_[newest_].step == next_step_;
}

bool Recovery::commit(uint64_t cycle) {
  advance(cycle);
  if (!can_commit(cycle)) {
    violation(cycle, "device access committed before its compare and checkpoint");
    return false;
  }
  committed_ = true;
  commit_cycle_ = cycle;
  record_ = Record();
  record_.exists = rollback_build_;
  record_.tag = buffers_[newest_].serial;
  record_.request = present_request_;
  record_.outstanding = true;
  record_retire_on_response_ = false;
  bus_transactions_++;
  return true;
}

void Recovery::respond(uint64_t cycle, const Response &response) {
  advance(cycle);
  record_.response = response;
  record_.outstanding = false;
  record_.before_rollback = false;
  if (record_retire_on_response_) {
    retire_record();
    record_retire_on_response_ = false;
  }
}

void Recovery::returned(uint64_t cycle) {
  advance(cycle);
  if (presented_) returned_ = true;
}

void Recovery::wfi(uint64_t cycle) {
  advance(cycle);
  wfi_cycle_ = cycle;
}

bool Recovery::answered_from_record(const Request &request, Response &response) {
  if (!answered_ || !(request == record_.request) || record_.outstanding) return false;
  response = record_.response;
  return true;
}

bool Recovery::replay_next(ReplayEntry &entry) const {
  if (!replay_ || replay_cursor_ >= replay_end_) return false;
  entry = replay_log_[replay_cursor_];
  return true;
}

void Recovery::divergence(uint64_t cycle) {
  advance(cycle);
  if (cycle < first_fail_) first_fail_ = cycle;
  if (alarm_at_ == ~0ull || alarm_at_ < now_) alarm_at_ = cycle + 4;
}

void Recovery::alarm(uint64_t cycle) {
  fault_status_ |= 1u << kFaultAlarm;
  if (!rollback_build_) {
    fault_status_ |= 1u << kFaultAlarmFatal;
    fatal_ = true;
    return;
  }

  // a main/checker alarm in the two cycles after a third-core alarm belongs to its decision
  if (deciding_ && rollbacks_.back().third_alarm && cycle <= forward_alarm_ + 2) {
    fallback(cycle, kFallbackNoMajority);
    return;
  }
  if (window_ || in_rollback()) {
    escalate(cycle, 1, "alarm inside the recovery window");
    return;
  }
  if (triple_) {
    begin_forward(cycle, false);
    return;
  }
  start_rollback(cycle);
}

// rollback step 1, from the alarm cycle; a fallback of a triple-core alarm starts it later with the
// target and horizon that the alarm latched
void Recovery::start_rollback(uint64_t alarm_cycle) {
  open_ = true;

  // the verified stream stops at the first failed compare
  while (!pending_.empty()) {
    if (pending_.back().recordable && reserved_) reserved_--;
    pending_.pop_back();
  }
  tap_pending_ = false;
  held_ = false;
  causes_ = 0;
  presented_ = false;
  committed_ = false;

  const Buffer &target = buffers_[newest_];
  RollbackResult result;
  result.alarm_cycle = alarm_cycle;
  result.target_step = target.step;
  result.target_serial = target.serial;
  result.horizon = std::max(verified_next_, target.step);
  for (size_t i = undo_.size(); i > target.undo_position; i--) result.unwound.push_back(undo_[i - 1]);
  undo_.resize(target.undo_position);
  undo_mark_ = undo_.size();
  for (size_t i = target.replay_position; i < replay_log_.size(); i++) result.to_replay.push_back(replay_log_[i]);

  // the unwind stops short of an uncorrectable entry, which it reads only after the flush
  result.applied_min = result.applied_max = result.unwound.size();
  for (size_t i = 0; i < result.unwound.size(); i++)
    if (result.unwound[i].flipped >= 2) {
      result.applied_min = result.applied_max = i;
      break;
    }
  horizon_ = result.horizon;
  replay_cursor_ = target.replay_position;
  replay_end_ = replay_log_.size();
  fetch_next_ = target.replay_position;
  fetch_pending_ = read_slot_ = event_slot_ = kNone;
  fetch_queue_.clear();
  replay_error_at_ = ~0ull;
  replay_ = target.step < horizon_;
  result.replay = replay_;
  record_armed_ = record_.exists && record_.tag == target.serial;
  if (record_.outstanding) record_.before_rollback = true;
  result.record_armed = record_armed_;
  arm_at_ = ~0ull;
  answered_ = false;
  outside_wait_ = 0;
  wfi_cycle_ = ~0ull;
  mcycle_ = target.mcycle;
  next_step_ = target.step;
  verified_next_ = target.step;
  retired_since_validation_ = 0;
  first_fail_ = ~0ull;
  alarm_at_ = ~0ull;
  rollback_start_ = alarm_cycle;
  window_ = true;
  rollbacks_.push_back(result);
  if (phase_ != kFailed) phase_ = kHalting;
}

void Recovery::flush(uint64_t cycle) {
  advance(cycle);
  if (phase_ != kHalting) return;
  phase_ = kRestoring;
  held_ = false;
  RollbackResult &rollback = rollbacks_.back();
  rollback.flush_cycle = cycle;

  // a forward recovery unwinds from S, once every store accepted before the flush has been appended
  if (forward_ || deciding_) {
    forward_restore_ = cycle + kUnwindDelay;
    return;
  }

  // the halted core can still perform a store before the flush, and its entry is unwound first
  size_t late = undo_.size() - undo_mark_;
  if (late) {
    size_t bad = rollback.applied_max;
    for (size_t i = undo_mark_; i < undo_.size(); i++) rollback.unwound.insert(rollback.unwound.begin(), undo_[i]);
    rollback.applied_min = rollback.applied_max = bad + late;
    for (size_t i = 0; i < late; i++)
      if (rollback.unwound[i].flipped >= 2) {
        rollback.applied_min = rollback.applied_max = i;
        break;
      }
    undo_.resize(undo_mark_);
  }
  schedule_checks(cycle, buffers_[newest_]);
}

// The unwind reads one entry a cycle and the restore one word a cycle, both from the unwind start.
// The record is read from the arm on. Each check result is reported a fixed delay after its read.
void Recovery::schedule_checks(uint64_t cycle, const Buffer &restored) {
  RollbackResult &rollback = rollbacks_.back();
  uint64_t start = unwind_start(rollback);
  size_t first = rollback.restart ? rollback.forward_entries : 0;
  size_t entries = rollback.unwound.size() - first;
  size_t bad_entry = entries;
  for (size_t i = 0; i < entries; i++)
    if (rollback.unwound[first + i].flipped >= 2) {
      bad_entry = i;
      break;
    }
  arm_at_ = arm_cycle(rollback);
  uint64_t restore_check = start + restored.flipped_word + kRestoreCheckDelay;
  uint64_t record_check = arm_at_ + kRecordCheckDelay;

  // the first uncorrectable word escalates, and the arm decision reads the request word even when the
  // record is absent, because the presence is its valid bit
  struct Found {
    uint64_t cycle;
    int rule;
    const char *reason;
  };
  std::vector<Found> found;
  if (bad_entry < entries) found.push_back({start + bad_entry + kUndoCheckDelay, 3, "uncorrectable undo entry read by the unwind"});
  if (restored.flipped >= 2) found.push_back({restore_check, 6, "uncorrectable restore word of the target"});
  if (record_armed_ && record_.flipped >= 2) found.push_back({record_check, 5, "uncorrectable gate record word of the armed record"});
  if (record_.request_flipped >= 2) found.push_back({record_check, 5, "uncorrectable gate record request word at the arm"});
  std::sort(found.begin(), found.end(),
            [](const Found &a, const Found &b) { return a.cycle != b.cycle ? a.cycle < b.cycle : a.rule < b.rule; });
  uint64_t stop = found.empty() ? ~0ull : found[0].cycle;

  // Corrections are reported up to the escalation cycle. The unwind still reports the entry it read
  // just before it stopped, one cycle later.
  for (size_t i = 0; i < bad_entry && i < entries; i++)
    if (rollback.unwound[first + i].flipped == 1 && (stop == ~0ull || start + i + kUndoCheckDelay <= stop + 1))
      report(start + i + kUndoCheckDelay, kFaultLogCorr);
  if (restored.flipped == 1 && restore_check <= stop) report(restore_check, kFaultLogCorr);
  if (((record_armed_ && record_.flipped == 1) || record_.request_flipped == 1) && record_check <= stop)
    report(record_check, kFaultLogCorr);
  if (!found.empty()) {
    escalate(found[0].cycle, found[0].rule, found[0].reason);
    return;
  }

  // the past-horizon cause is raised when there is nothing to replay
  if (!replay_) raise(cycle, kCauseHorizon);
}

std::string Recovery::gate_state() const {
  char text[200];
  snprintf(text, sizeof text,
           "presented %d in cycle %lu, committed %d, alarm due %ld, record %d tag %u outstanding %d armed %d, "
           "newest step %lu, next step %lu, tap pending %d",
           presented_, (unsigned long)present_cycle_, committed_, alarm_at_ == ~0ull ? -1l : long(alarm_at_),
           record_.exists, record_.tag, record_.outstanding, record_armed_, (unsigned long)buffers_[newest_].step,
           (unsigned long)next_step_, tap_pending_);
  return text;
}

void Recovery::flip_undo(size_t age, int bits) {
  if (age < undo_live()) undo_[undo_.size() - 1 - age].flipped = bits;
}

void Recovery::flip_replay(size_t age, int bits) {
  if (age < replay_log_.size()) replay_log_[replay_log_.size() - 1 - age].flipped = bits;
}

void Recovery::flip_buffer(bool target, int bits, int word) {
  // the recovery point of a forward recovery is tapped into the other buffer
  Buffer &buffer = !target && forward_ ? point_ : buffers_[target ? newest_ : 1 - newest_];
  buffer.flipped = bits;
  buffer.flipped_word = word;
}

void Recovery::flip_record(int bits) {
  if (!record_.exists) return;
  record_.flipped = bits;
  read_armed_record(now_ + 1, bits);
}

void Recovery::flip_request(int bits) {
  record_.request_flipped = bits;
  read_armed_record(now_ + 1, bits);
}

// An armed record is read until it answers the re-executed access, also while that access waits
// for an outstanding response after its match. A word in error from the given cycle is read with it
// in that cycle, or at the arm when the error came before it.
void Recovery::read_armed_record(uint64_t cycle, int bits) {
  if (phase_ != kRestoring || !record_armed_ || (answered_ && returned_)) return;
  cycle = std::max(cycle, arm_at_) + kRecordCheckDelay;
  if (bits == 1) report(cycle, kFaultLogCorr);
  if (bits >= 2) escalate(cycle, 5, "uncorrectable gate record word read to answer the armed access");
}

// the retirement writes the request word back with fresh check bits
void Recovery::retire_record() {
  record_.exists = false;
  record_.request_flipped = 0;
}

void Recovery::skip_counted_cycles(uint64_t cycles) {
  if (in_rollback()) rollback_start_ -= cycles;
}

Recovery::Dtcm Recovery::unwind(const Dtcm &before, const std::vector<UndoEntry> &unwound, size_t applied) {
  Dtcm after = before;
  for (size_t i = 0; i < applied && i < unwound.size(); i++) after[unwound[i].address] = unwound[i].old_data;
  return after;
}

std::vector<size_t> Recovery::unwind_counts(const RollbackResult &rollback, const Dtcm &before, const Dtcm &after) {
  std::vector<size_t> counts;
  for (size_t applied = rollback.applied_min; applied <= rollback.applied_max; applied++)
    if (unwind(before, rollback.unwound, applied) == after) counts.push_back(applied);
  return counts;
}

void Recovery::replace_replay(size_t age, const ReplayEntry &entry) {
  if (age < replay_log_.size()) replay_log_[replay_log_.size() - 1 - age] = entry;
}

void Recovery::replace_record(const Request &request) {
  if (record_.exists) record_.request = request;
}

void Recovery::replace_record_tag(uint32_t tag) {
  if (record_.exists) record_.tag = tag;
}

}  // namespace cw_tlm
