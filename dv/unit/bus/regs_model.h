#pragma once

#include <cstdint>

// register block, fault collection and watchdog, modelled from the register map rules
namespace regs {

enum Offset : uint32_t {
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

const uint32_t kAllOffsets[] = {
    kId,          kBuild,         kLock,          kCtrl,          kStatus,        kMode,
    kBootAddr,    kBootAddr1,     kDebugAddr,     kCkptInterval,  kBusTimeout,    kScrubInterval,
    kWdgCtrl,     kWdgMin,        kWdgMax,        kWdgKick,       kReactTimeout,  kErrpinPeriod,
    kFaultIrqEn,  kFaultStatus,   kFaultAck,      kFaultFirst,    kAlarmCount,    kRollbackCount,
    kCorrCount,   kEccAddr,       kBusErrAddr,    kCkptCount,     kCkptHold,      kRunCycles,
    kLastRecovery, kSelftestStatus, kSelftestPeriod, kEccInject,   kSafeReq,       kForwardStatus,
    kForwardCountMain, kForwardCountCheck, kForwardCountThird};

const uint32_t kIdValue = 0x43570100;
const uint32_t kLockKey1 = 0x4C4F434B;
const uint32_t kLockKey2 = 0xB3B0BCB4;
const uint32_t kKickKey = 0x4B49434B;
const uint32_t kSafeKey = 0x53414645;

// fault sources and classes
const int kSources = 21;
const uint32_t kSourceMask = (1u << kSources) - 1;
const int kTcmCorr = 0, kLogCorr = 1, kAlarm = 2, kRecovered = 3, kEscalated = 4, kTcmUncorr = 7, kLogUncorr = 8;
const int kWatchdog = 9, kReaction = 10, kBusTimeout_ = 11, kBusError = 12, kSafeReqSrc = 15;
const int kRbWindow = 16, kRbLimit = 17, kRbMismatch = 18, kAlarmThird = 19, kForward = 20;
const uint32_t kCorrectedMask = (1u << 0) | (1u << 1) | (1u << 11) | (1u << 12);
const uint32_t kRecoveredMask = (1u << kRecovered) | (1u << kForward);
const uint32_t kFatalMask =
    kSourceMask & ~kCorrectedMask & ~kRecoveredMask & ~(1u << kAlarm) & ~(1u << kAlarmThird);

// MODE, BUILD and FORWARD_STATUS
const uint32_t kModeSplit = 1, kModeTriple = 2;
const uint32_t kBuildAll = 0xF;
const uint32_t kMinorityMain = 0, kMinorityCheck = 1, kMinorityThird = 2, kMinorityNone = 3;
// escalation rules that report a cause of their own, each also reports ESCALATED
const uint32_t kEscalationCauses = (1u << kRbWindow) | (1u << kRbLimit) | (1u << kRbMismatch);

inline bool is_locked_config(uint32_t off) {
  switch (off) {
    case kMode: case kBootAddr: case kBootAddr1: case kDebugAddr: case kCkptInterval:
    case kBusTimeout: case kWdgCtrl: case kWdgMin: case kWdgMax: case kReactTimeout:
    case kErrpinPeriod: case kFaultIrqEn: case kSelftestPeriod: case kEccInject:
      return true;
    default:
      return false;
  }
}

inline bool is_functional(uint32_t off) {
  switch (off) {
    case kCtrl: case kStatus: case kScrubInterval: case kCkptCount: case kCkptHold:
    case kRunCycles: case kEccInject:
      return true;
    default:
      return false;
  }
}

inline bool is_read_only(uint32_t off) {
  switch (off) {
    case kId: case kBuild: case kStatus: case kFaultFirst: case kAlarmCount: case kRollbackCount:
    case kCorrCount: case kEccAddr: case kBusErrAddr: case kCkptCount: case kCkptHold:
    case kRunCycles: case kLastRecovery: case kSelftestStatus: case kForwardStatus:
    case kForwardCountMain: case kForwardCountCheck: case kForwardCountThird:
      return true;
    default:
      return false;
  }
}

struct Result {
  uint32_t rdata = 0;
  bool err = false;
};

// inputs sampled in one cycle
struct Cycle {
  bool rst_n = true;
  bool init_done = false;
  uint32_t src = 0;
  uint32_t ecc_addr = 0;
  uint32_t bus_addr = 0;
  bool ckpt_valid = false;
  bool ckpt_hold = false;
  bool recovery_valid = false;
  uint32_t recovery_cycles = 0;
  bool forward = false;
  bool forward_event = false;
  uint32_t forward_minority = 0;
  bool fallback_event = false;
  uint32_t forward_fallback = 0;
};

class Model {
 public:
  // power-on domain
  bool locked, lock_armed, split, triple, triple_active, wdg_en;
  uint32_t boot, boot1, debug, ckpt_interval, bus_timeout, wdg_min, wdg_max, react_timeout;
  uint32_t errpin_period, irq_en, selftest_period, last_recovery, selftest_status;
  uint32_t forward_minority, forward_fallback, forward_count[3];
  // functional domain
  bool run, scrub_en;
  uint32_t scrub_interval, ecc_inject, ckpt_count, ckpt_hold, run_cycles;
  // fault collection
  uint32_t status, first, alarm_count, rollback_count, corr_count, ecc_addr, bus_addr;
  bool irq, safe, err_pin, react_active, react_expire;
  uint32_t react_left, errpin_count;
  // watchdog
  bool wdg_active, wdg_safe, wdg_fault;
  uint32_t wdg_count;
  // pulses produced by a register write, seen by their consumers in the next cycle
  bool ack_pulse, safe_pulse, kick_pulse;

  void power_on() {
    locked = lock_armed = split = triple = triple_active = wdg_en = false;
    boot = 0x80000000;
    boot1 = 0x80008000;
    debug = 0x80000800;
    ckpt_interval = 1024;
    bus_timeout = 4096;
    wdg_min = 0;
    wdg_max = 0x00FFFFFF;
    react_timeout = 0x10000;
    errpin_period = 1024;
    irq_en = 0;
    selftest_period = 0x10000;
    last_recovery = selftest_status = 0;
    forward_minority = kMinorityNone;
    forward_fallback = 0;
    forward_count[0] = forward_count[1] = forward_count[2] = 0;
    status = first = alarm_count = rollback_count = corr_count = ecc_addr = bus_addr = 0;
    irq = safe = err_pin = react_active = react_expire = false;
    react_left = errpin_count = 0;
    wdg_active = wdg_safe = wdg_fault = false;
    wdg_count = 0;
    ack_pulse = safe_pulse = kick_pulse = false;
    functional_reset();
  }

  void functional_reset() {
    run = scrub_en = false;
    scrub_interval = 1024;
    ecc_inject = 0;
    ckpt_count = ckpt_hold = run_cycles = 0;
  }

  uint32_t status_word(const Cycle& in) const {
    return (in.init_done ? 1u : 0u) | (run ? 2u : 0u) | (split ? 4u : 0u) |
           ((safe || wdg_safe) ? 32u : 0u) | (locked ? 128u : 0u) | (triple_active ? 256u : 0u) |
           (in.forward ? 512u : 0u);
  }

  // read value and refusal of one access, without side effects
  Result decide(bool write, uint32_t off, uint32_t wdata, uint32_t strb, const Cycle& in) const {
    Result r;
    bool known = false;
    for (uint32_t o : kAllOffsets) known = known || o == off;
    if (!known) {
      r.err = true;
      return r;
    }
    if (is_functional(off) && !in.rst_n) {
      r.err = true;
      return r;
    }
    if (write) {
      r.err = strb != 0xF || is_read_only(off) || (locked && is_locked_config(off));
      if (off == kMode && run) r.err = true;
      if (off == kMode && (wdata & (kModeSplit | kModeTriple)) == (kModeSplit | kModeTriple)) r.err = true;
      if (off == kMode && (wdata & kModeSplit) && triple_active) r.err = true;
      if (off == kCtrl && (wdata & 1) && !in.init_done) r.err = true;
      if (off == kCkptInterval && (wdata < 256 || wdata > 4096)) r.err = true;
      if (off == kBusTimeout && wdata < 16) r.err = true;
      if (r.err) return r;
    }
    switch (off) {
      case kId: r.rdata = kIdValue; break;
      case kBuild: r.rdata = kBuildAll; break;
      case kLock: r.rdata = locked; break;
      case kCtrl: r.rdata = (run ? 1 : 0) | (scrub_en ? 2 : 0); break;
      case kStatus: r.rdata = status_word(in); break;
      case kMode: r.rdata = (split ? kModeSplit : 0) | (triple ? kModeTriple : 0); break;
      case kBootAddr: r.rdata = boot; break;
      case kBootAddr1: r.rdata = boot1; break;
      case kDebugAddr: r.rdata = debug; break;
      case kCkptInterval: r.rdata = ckpt_interval; break;
      case kBusTimeout: r.rdata = bus_timeout; break;
      case kScrubInterval: r.rdata = scrub_interval; break;
      case kWdgCtrl: r.rdata = wdg_en; break;
      case kWdgMin: r.rdata = wdg_min; break;
      case kWdgMax: r.rdata = wdg_max; break;
      case kReactTimeout: r.rdata = react_timeout; break;
      case kErrpinPeriod: r.rdata = errpin_period; break;
      case kFaultIrqEn: r.rdata = irq_en; break;
      case kFaultStatus: r.rdata = status; break;
      case kFaultFirst: r.rdata = first; break;
      case kAlarmCount: r.rdata = alarm_count; break;
      case kRollbackCount: r.rdata = rollback_count; break;
      case kCorrCount: r.rdata = corr_count; break;
      case kEccAddr: r.rdata = ecc_addr; break;
      case kBusErrAddr: r.rdata = bus_addr; break;
      case kCkptCount: r.rdata = ckpt_count; break;
      case kCkptHold: r.rdata = ckpt_hold; break;
      case kRunCycles: r.rdata = run_cycles; break;
      case kLastRecovery: r.rdata = last_recovery; break;
      case kSelftestStatus: r.rdata = selftest_status; break;
      case kSelftestPeriod: r.rdata = selftest_period; break;
      case kEccInject: r.rdata = ecc_inject; break;
      case kForwardStatus: r.rdata = forward_minority | (forward_fallback << 4); break;
      case kForwardCountMain: r.rdata = forward_count[kMinorityMain]; break;
      case kForwardCountCheck: r.rdata = forward_count[kMinorityCheck]; break;
      case kForwardCountThird: r.rdata = forward_count[kMinorityThird]; break;
      default: r.rdata = 0; break;
    }
    return r;
  }

  // one cycle: an optional register access, then every counter and timer
  Result step(const Cycle& in, bool access, bool write, uint32_t off, uint32_t wdata,
              uint32_t strb, bool inject_taken = false) {
    // the functional domain clears asynchronously, so its reset is already seen in this cycle
    if (!in.rst_n) functional_reset();
    Result r = access ? decide(write, off, wdata, strb, in) : Result();

    // faults see the pulses of the previous write
    uint32_t src = in.src | (wdg_fault ? 1u << kWatchdog : 0) | (react_expire ? 1u << kReaction : 0) |
                   (safe_pulse ? 1u << kSafeReqSrc : 0) | ((in.src & kEscalationCauses) ? 1u << kEscalated : 0);
    // a clear takes effect in its own write cycle, and a new report of the same cycle wins
    bool clear_now = access && write && !r.err && off == kFaultStatus;
    uint32_t status_next = (status & ~(clear_now ? wdata & kSourceMask : 0u)) | src;
    bool irq_next = ((status_next & kCorrectedMask) && (irq_en & 1)) ||
                    ((status_next & kRecoveredMask) && (irq_en & 2));
    uint32_t fatal = src & kFatalMask;
    uint32_t first_next = (fatal && !safe) ? fatal : first;
    bool safe_next = safe || fatal;
    auto bump = [](uint32_t v) { return v == 0xFFFFFFFFu ? v : v + 1; };
    // each of the two alarms counts, so both in one cycle add two
    uint32_t alarm_next = (in.src >> kAlarm) & 1 ? bump(alarm_count) : alarm_count;
    alarm_next = (in.src >> kAlarmThird) & 1 ? bump(alarm_next) : alarm_next;
    uint32_t rollback_next = (in.src >> kRecovered) & 1 ? bump(rollback_count) : rollback_count;
    uint32_t corr_next = (in.src & 3) ? bump(corr_count) : corr_count;
    uint32_t ecc_next = (in.src & ((1u << kTcmCorr) | (1u << kTcmUncorr))) ? in.ecc_addr : ecc_addr;
    uint32_t bus_next = (in.src & ((1u << kBusTimeout_) | (1u << kBusError))) ? in.bus_addr : bus_addr;

    // reaction timer
    bool react_active_next = react_active;
    uint32_t react_left_next = react_left;
    bool react_expire_next = false;
    bool recovered = (in.src & kRecoveredMask) != 0;
    if (recovered && (!react_active || ack_pulse)) {
      react_active_next = true;
      react_left_next = react_timeout;
    } else if (react_active) {
      if (ack_pulse) {
        react_active_next = false;
      } else if (react_left <= 1) {
        react_active_next = false;
        react_expire_next = true;
      } else {
        react_left_next = react_left - 1;
      }
    }

    // error pin
    bool pin_next = err_pin;
    uint32_t pin_count_next = errpin_count;
    if (safe) {
      pin_next = false;
      pin_count_next = 0;
    } else if (run) {
      if (errpin_count + 1 >= errpin_period) {
        pin_count_next = 0;
        pin_next = !err_pin;
      } else {
        pin_count_next = errpin_count + 1;
      }
    } else {
      pin_count_next = 0;
    }

    // watchdog
    bool wdg_on = wdg_en && run && !wdg_safe;
    bool wdg_active_next = wdg_active;
    uint32_t wdg_count_next = wdg_count;
    bool wdg_fault_next = false;
    bool wdg_safe_next = wdg_safe;
    // the count is zero in the cycle the window opens, so a maximum of zero expires there
    bool wdg_early = wdg_active && kick_pulse && wdg_count < wdg_min;
    bool wdg_late = !kick_pulse && (wdg_active ? wdg_count >= wdg_max : wdg_max == 0);
    if (!wdg_on) {
      wdg_active_next = false;
      wdg_count_next = 0;
    } else if (wdg_early || wdg_late) {
      wdg_active_next = false;
      wdg_fault_next = true;
      wdg_safe_next = true;
    } else if (!wdg_active || kick_pulse) {
      wdg_active_next = true;
      wdg_count_next = 1;
    } else {
      wdg_count_next = wdg_count + 1;
    }

    // functional counters
    uint32_t run_cycles_next = run ? run_cycles + 1 : run_cycles;
    uint32_t ckpt_count_next = in.ckpt_valid ? ckpt_count + 1 : ckpt_count;
    uint32_t ckpt_hold_next = in.ckpt_hold ? ckpt_hold + 1 : ckpt_hold;
    if (in.recovery_valid) last_recovery = in.recovery_cycles;
    // the mode in effect is taken from MODE in every cycle of the functional reset
    if (!in.rst_n) triple_active = triple;
    if (in.forward_event) {
      forward_minority = in.forward_minority & 3;
      if (forward_minority < 3) forward_count[forward_minority] = bump(forward_count[forward_minority]);
    }
    if (in.fallback_event) forward_fallback = in.forward_fallback & 7;

    // write effects
    ack_pulse = safe_pulse = kick_pulse = false;
    if (inject_taken) ecc_inject = 0;
    if (access && write) {
      bool ok = !r.err;
      bool armed_before = lock_armed;
      lock_armed = ok && off == kLock && wdata == kLockKey1;
      if (ok && off == kLock && wdata == kLockKey2 && armed_before) locked = true;
    }
    if (access && write && !r.err) {
      switch (off) {
        case kCtrl:
          run = run || (wdata & 1);
          scrub_en = (wdata >> 1) & 1;
          break;
        case kMode:
          split = wdata & kModeSplit;
          triple = wdata & kModeTriple;
          break;
        case kBootAddr: boot = wdata & ~1u; break;
        case kBootAddr1: boot1 = wdata & ~1u; break;
        case kDebugAddr: debug = wdata & ~1u; break;
        case kCkptInterval: ckpt_interval = wdata; break;
        case kBusTimeout: bus_timeout = wdata; break;
        case kScrubInterval: scrub_interval = wdata; break;
        case kWdgCtrl: wdg_en = wdata & 1; break;
        case kWdgMin: wdg_min = wdata; break;
        case kWdgMax: wdg_max = wdata; break;
        case kWdgKick: kick_pulse = wdata == kKickKey; break;
        case kReactTimeout: react_timeout = wdata; break;
        case kErrpinPeriod: errpin_period = wdata; break;
        case kFaultIrqEn: irq_en = wdata & 3; break;
        case kFaultAck: ack_pulse = true; break;
        case kSelftestPeriod: selftest_period = wdata; break;
        case kEccInject: ecc_inject = wdata & 3; break;
        case kSafeReq: safe_pulse = wdata == kSafeKey; break;
        default: break;
      }
    }

    status = status_next;
    irq = irq_next;
    first = first_next;
    safe = safe_next;
    alarm_count = alarm_next;
    rollback_count = rollback_next;
    corr_count = corr_next;
    ecc_addr = ecc_next;
    bus_addr = bus_next;
    react_active = react_active_next;
    react_left = react_left_next;
    react_expire = react_expire_next;
    err_pin = pin_next;
    errpin_count = pin_count_next;
    wdg_active = wdg_active_next;
    wdg_count = wdg_count_next;
    wdg_fault = wdg_fault_next;
    wdg_safe = wdg_safe_next;
    run_cycles = run_cycles_next;
    ckpt_count = ckpt_count_next;
    ckpt_hold = ckpt_hold_next;
    if (!in.rst_n) functional_reset();
    return r;
  }
};

}  // namespace regs
