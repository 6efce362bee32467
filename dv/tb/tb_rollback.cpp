#include <sstream>

#include "tb.h"

namespace {

constexpr int kTapWords = 27;
constexpr int kArchMode = 32;
constexpr int kArchStep = 33;
constexpr int kArchMstatus = 34;
constexpr int kArchMcountinhibit = 42;
constexpr int kArchMcycle = 52;
constexpr int kArchDcsr = 55;
constexpr int kArchWords = 58;
constexpr uint64_t kResetMstatus = 0x0000000200000000ull;
constexpr uint64_t kResetDcsr = 0x40000003ull;
constexpr uint64_t kPrivMachine = 3;

// architectural words by restore index, as signals of the core found by vpi
const char *kArchSignals[kArchWords] = {
    "u_csr.pc_q",          "u_regfile.rf_gpr[1]",  "u_regfile.rf_gpr[2]",  "u_regfile.rf_gpr[3]",
    "u_regfile.rf_gpr[4]",  "u_regfile.rf_gpr[5]",  "u_regfile.rf_gpr[6]",  "u_regfile.rf_gpr[7]",
    "u_regfile.rf_gpr[8]",  "u_regfile.rf_gpr[9]",  "u_regfile.rf_gpr[10]", "u_regfile.rf_gpr[11]",
    "u_regfile.rf_gpr[12]", "u_regfile.rf_gpr[13]", "u_regfile.rf_gpr[14]", "u_regfile.rf_gpr[15]",
    "u_regfile.rf_gpr[16]", "u_regfile.rf_gpr[17]", "u_regfile.rf_gpr[18]", "u_regfile.rf_gpr[19]",
    "u_regfile.rf_gpr[20]", "u_regfile.rf_gpr[21]", "u_regfile.rf_gpr[22]", "u_regfile.rf_gpr[23]",
    "u_regfile.rf_gpr[24]", "u_regfile.rf_gpr[25]", "u_regfile.rf_gpr[26]", "u_regfile.rf_gpr[27]",
    "u_regfile.rf_gpr[28]", "u_regfile.rf_gpr[29]", "u_regfile.rf_gpr[30]", "u_regfile.rf_gpr[31]",
    "u_csr.mode_word",      "u_csr.step_q",         "u_csr.mstatus_word",   "u_csr.mtvec_q",
    "u_csr.mepc_q",         "u_csr.mcause_q",       "u_csr.mtval_q",        "u_csr.mscratch_q",
    "u_csr.mie_q",          "u_csr.mcounteren_word", "u_csr.mcountinhibit_word", "u_csr.pmpcfg_q",
    "u_csr.pmpaddr_q[0]",   "u_csr.pmpaddr_q[1]",   "u_csr.pmpaddr_q[2]",   "u_csr.pmpaddr_q[3]",
    "u_csr.pmpaddr_q[4]",   "u_csr.pmpaddr_q[5]",   "u_csr.pmpaddr_q[6]",   "u_csr.pmpaddr_q[7]",
    "u_csr.mcycle_q",       "u_csr.minstret_q",     "u_csr.resv_addr_q",    "u_csr.dcsr_word",
    "u_csr.dpc_q",          "u_csr.dscratch0_q"};

const char *kArchNames[kArchWords - 32] = {"mode",        "step",        "mstatus",     "mtvec",       "mepc",
                                           "mcause",      "mtval",       "mscratch",    "mie",         "mcounteren",
                                           "mcountinhibit", "pmpcfg0",   "pmpaddr0",    "pmpaddr1",    "pmpaddr2",
                                           "pmpaddr3",    "pmpaddr4",    "pmpaddr5",    "pmpaddr6",    "pmpaddr7",
                                           "mcycle",      "minstret",    "resv_addr",   "dcsr",        "dpc",
                                           "dscratch0"};

bool in_dtcm(uint64_t addr) { return addr >= kDtcmBase && addr < kDtcmBase + kTcmBytes; }

// device accesses that the gate sends to axi rather than to the register block
bool on_axi(uint64_t addr) { return addr < (1ull << 32) && !(addr >= kItcmBase && addr < kRegsBase + 0x1000); }

uint64_t tap_word(const std::vector<uint64_t> &words, int arch_index) {
  int index = arch_index == 0 ? 0 : arch_index - 31;
  return index < int(words.size()) ? words[index] : 0;
}

bool same_event(const RetireEvent &a, const RetireEvent &b) {
  return a.pc == b.pc && a.insn == b.insn && a.rd == b.rd && a.value == b.value && a.trap_kind == b.trap_kind &&
         a.cause == b.cause && a.tval == b.tval && a.input_read == b.input_read;
}

}  // namespace

// the dtcm layout is learned from patterns written through the window, then the words are cleared again
void Testbench::calibrate_dtcm() {
  dtcm_.discover();
  for (uint32_t word : TcmView::pattern_words()) {
    uint64_t value = TcmView::pattern_value(word);
    apb_write(kApbDtcm + 8 * word, uint32_t(value));
    apb_write(kApbDtcm + 8 * word + 4, uint32_t(value >> 32));
  }
  for (int i = 0; i < 4; i++) tick();
  if (!dtcm_.calibrate()) note("dtcm: bank layout not found through vpi, restored words cannot be read");
  for (uint32_t word : TcmView::pattern_words()) {
    apb_write(kApbDtcm + 8 * word, 0);
    apb_write(kApbDtcm + 8 * word + 4, 0);
  }
  if (options_.verbose) dtcm_.list(stdout);

  // the model starts from the program image, every other word was cleared by the tcm initialization
  dtcm_model_.clear();
  for (const auto &segment : elf_.segments)
    for (size_t i = 0; i < segment.second.size(); i++) {
      uint64_t addr = segment.first + i;
      if (!in_dtcm(addr)) continue;
      uint32_t offset = uint32_t(addr - kDtcmBase) & ~7u;
      dtcm_model_[offset] |= uint64_t(segment.second[i]) << (8 * (addr & 7));
    }
  newest_ = Checkpoint{0, {}, false};
}

// state tap of the main core, and its validation four cycles later when no alarm came first
void Testbench::track_checkpoints() {
  static const Probe *tap_valid = nullptr, *tap_data = nullptr, *dmem[4] = {}, *request = nullptr, *hold = nullptr;
  static bool looked = false;
  if (!looked) {
    looked = true;
    request = probes_.find(0, "ckpt_req");
    hold = probes_.find(0, "ckpt_hold");
    tap_valid = probes_.find(0, "ckpt_tap_valid");
    tap_data = probes_.find(0, "ckpt_tap_data");
    const char *names[4] = {"dmem_req_valid", "dmem_req_write", "dmem_req_amo", "dmem_req_addr"};
    for (int i = 0; i < 4; i++) dmem[i] = probes_.find(0, names[i]);
  }

  // dtcm words the main core writes, including stores whose retirement a rollback discards
  if (dmem[0] && dmem[3] && probes_.read(*dmem[0]) &&
      ((dmem[1] && probes_.read(*dmem[1])) || (dmem[2] && probes_.read(*dmem[2])))) {
    uint64_t addr = probes_.read(*dmem[3]);
    if (in_dtcm(addr)) dmem_writes_.push_back({cycle_, uint32_t(addr - kDtcmBase) & ~7u});
  }

  // checkpoint requests, and the freeze from the first held cycle to the tap
  bool requested = request && probes_.read(*request);
  if (requested && !request_last_) trigger("req", ++requests_seen_);
  request_last_ = requested;
  bool held = hold && probes_.read(*hold);
  if (held && !hold_last_) hold_start_ = cycle_;
  hold_last_ = held;

  if (tap_valid && tap_data && probes_.read(*tap_valid)) {
    std::vector<uint32_t> raw;
    probes_.read_words(*tap_data, raw);
    Checkpoint tap{cycle_, {}, dev_valid_last_[0]};
    if (held) {
      uint64_t freeze = cycle_ - hold_start_ + 1;
      if (freeze > longest_freeze_) longest_freeze_ = freeze;
      if (freeze > 8) fail("checkpoint: freeze of %lu cycles before the tap, the limit is 8", freeze);
    }
    for (int i = 0; i < kTapWords; i++)
      tap.words.push_back(2 * i + 1 < int(raw.size()) ? uint64_t(raw[2 * i]) | uint64_t(raw[2 * i + 1]) << 32 : 0);
    if (!pending_taps_.empty()) fail("checkpoint: tap at step %lu while the previous tap awaits validation",
                                     tap_word(tap.words, kArchStep));
    if (options_.verbose)
      note("checkpoint: tap at step %lu pc 0x%lx", tap_word(tap.words, kArchStep), tap_word(tap.words, 0));

    if (!rollbacks_.empty() && rollbacks_.back().done && !replay_expect_.empty()) taps_in_replay_++;

    // A boundary at the step of the newest checkpoint reuses it, so its tap is never validated. The
    // recovery point of a forward recovery is validated before the resume, and the past-horizon
    // request at the resume reuses it before its first retirement.
    uint64_t tap_step = tap_word(tap.words, kArchStep);
    bool at_point = triple_ && !rollbacks_.empty() && !rollbacks_.back().done && rollbacks_.back().decided &&
                    rollbacks_.back().minority >= 0 && tap_step == rollbacks_.back().donor_step;
    if (tap_step == tap_word(newest_.words, kArchStep) || at_point)
      reused_taps_++;
    else
      pending_taps_.push_back(tap);
    taps_seen_++;
    trigger("tap", taps_seen_);
  }

  // An alarm in cycles b to b+4 leaves the tap of cycle b invalid. In triple-core mode a main/checker
  // alarm in the two cycles after a third-core alarm is masked, because the main/checker compare stops
  // with the compares made in the third-core alarm cycle.
  bool alarm_now = !episodes_.empty() && episodes_.back().divergence + 4 == cycle_;
  bool third_now = triple_ && !third_episodes_.empty() && third_episodes_.back().driven + 2 == cycle_;
  bool open = !rollbacks_.empty() && !rollbacks_.back().done;
  if (alarm_now && open && rollbacks_.back().third_alarm && cycle_ <= rollbacks_.back().alarm + 2) {
    note("recovery: main/checker divergence at cycle %lu inside the decision of the third-core alarm",
         episodes_.back().divergence);
    rollbacks_.back().minority = -1;
    rollbacks_.back().fallback = 1;
    alarm_now = false;
  }
  if (third_now && open) {
    note("recovery: third-core divergence at cycle %lu masked by the recovery in progress", third_episodes_.back().driven);
    third_episodes_.pop_back();
    third_now = false;
  }
  if (third_now && alarm_now) third_now = false;
  alarm_now |= third_now;
  for (size_t i = 0; i < pending_taps_.size();) {
    if (alarm_now) {
      note("checkpoint: tap of cycle %lu at step %lu invalidated by the alarm", pending_taps_[i].tap_cycle,
           tap_word(pending_taps_[i].words, kArchStep));
      pending_taps_.erase(pending_taps_.begin() + long(i));
      invalidated_taps_++;
    } else if (pending_taps_[i].tap_cycle + 4 == cycle_) {
      newest_ = pending_taps_[i];
      validated_.push_back(newest_);
      retired_since_validation_ = 0;
      pending_taps_.erase(pending_taps_.begin() + long(i));

      // nothing before the newest checkpoint is ever unwound
      uint64_t step = tap_word(newest_.words, kArchStep);
      size_t keep = 0;
      while (keep < journal_.size() && journal_[keep].step < step) keep++;
      journal_.erase(journal_.begin(), journal_.begin() + long(keep));
      keep = 0;
      while (keep < dmem_writes_.size() && dmem_writes_[keep].first < newest_.tap_cycle) keep++;
      dmem_writes_.erase(dmem_writes_.begin(), dmem_writes_.begin() + long(keep));
      if (options_.verbose) note("checkpoint: validated at step %lu", tap_word(newest_.words, kArchStep));
    } else {
      i++;
    }
  }
  if (alarm_now && rollback_build_) begin_rollback(third_now);

  // resume cycle: the main core leaves the halt of the rollback, the checker two cycles later
  static const Probe *halt = probes_.find(0, "ctl_halt");
  if (rollbacks_.empty()) return;
  Rollback &rollback = rollbacks_.back();
  if (!rollback.done) {
    bool halted = halt && probes_.read(*halt);
    if (halted && !rollback.halt_seen) rollback.halt_seen = cycle_;
    if (!rollback.resume) take_snapshot(0);
    if (rollback.halt_seen && !halted && !rollback.resume) rollback.resume = cycle_;
  }
  bool checker_open = !rollback.done || (checker_check_at_ && cycle_ < checker_check_at_);
  if (checker_open && (!rollback.resume || cycle_ <= rollback.resume + 2)) take_snapshot(1);
  if (checker_check_at_ && cycle_ == checker_check_at_) check_restore(1);
  bool third_open = triple_ && (!rollback.done || (third_check_at_ && cycle_ < third_check_at_));
  if (third_open && (!rollback.resume || cycle_ <= rollback.resume + 4)) take_snapshot(kCoreThird);
  if (third_check_at_ && cycle_ == third_check_at_) check_restore(kCoreThird);
  check_status_reads();
}

// STATUS.ROLLBACK from the alarm to the first retirement, STATUS.REPLAY while verified events are replayed
void Testbench::check_status_reads() {
  for (size_t i = 0; i < status_reads_.size();) {
    const StatusRead &read = status_reads_[i];
    if (!read.op->done) {
      i++;
      continue;
    }
    uint32_t value = read.op->rdata;
    bool rolling = !rollbacks_.empty() && !rollbacks_.back().done;
    int alarm_bit = !rollbacks_.empty() && rollbacks_.back().third_alarm ? kFaultAlarmThird : kFaultAlarm;
    uint32_t busy = 1u << kStatusRollback | (triple_ ? 1u << kStatusForward : 0u);
    if (read.op->slverr) {
      fail("status: register 0x%03x read answered PSLVERR during a rollback", read.offset);
    } else if (read.offset == kRegFaultStatus && !(value & (1u << alarm_bit))) {
      fail("status: FAULT_STATUS 0x%08x lacks %s after the alarm", value, triple_ && alarm_bit == kFaultAlarmThird ? "ALARM_THIRD" : "ALARM");
    } else if (read.offset == kRegStatus && read.in_rollback && rolling && !(value & busy)) {
      fail("status: STATUS 0x%08x lacks %s between the alarm and the first retirement", value,
           triple_ ? "ROLLBACK or FORWARD" : "ROLLBACK");
    } else if (read.offset == kRegStatus && !read.in_rollback) {
      if (value & busy)
        fail("status: STATUS 0x%08x shows %s after the first retirement", value, triple_ ? "ROLLBACK or FORWARD" : "ROLLBACK");
      if (!replay_expect_.empty() && !(value & (1u << kStatusReplay)))
        fail("status: STATUS 0x%08x lacks REPLAY while verified events are re-executed", value);
    }
    status_reads_.erase(status_reads_.begin() + long(i));
  }
}

void Testbench::begin_rollback(bool third_alarm) {
  Rollback rollback;
  rollback.alarm = cycle_;
  rollback.target = newest_;
  rollback.third_alarm = third_alarm;
  rollback.divergence = third_alarm ? third_episodes_.back().driven - 4 : episodes_.back().divergence;

  // The donor's retired state at its freeze in the alarm cycle is the recovery point, including the
  // event that its retire port shows in that cycle. After a third-core alarm the checker is the
  // donor and the third core the minority.
  if (triple_) {
    third_stopped_ = true;
    const std::deque<RetireEvent> &donor = recent_[donor_of(rollback)];
    rollback.donor_step = donor.empty() ? 0 : donor.back().step + 1;
    if (third_alarm) {
      rollback.decided = true;
      rollback.minority = kCoreThird;
      main_compare_stop_ = cycle_ + 1;
    }
  }

  // the horizon follows the last event that retired before the first failed compare
  uint64_t target = tap_word(newest_.words, kArchStep);
  rollback.horizon = target;
  for (const RetireEvent &event : trace_)
    if (event.cycle + 4 < cycle_ && event.step + 1 > rollback.horizon) rollback.horizon = event.step + 1;

  // dtcm words written since the target, by retired stores and by any store the main core performed
  for (const UndoRecord &record : journal_)
    if (record.step >= target) rollback.words.insert(record.offset);
  for (const auto &write : dmem_writes_)
    if (write.first >= newest_.tap_cycle) rollback.words.insert(write.second);
  rollbacks_.push_back(rollback);
  snapshot_[0].valid = snapshot_[1].valid = false;
  status_reads_.push_back({apb_->post(false, kApbRegs + kRegFaultStatus, 0, 0), kRegFaultStatus, true});
  status_reads_.push_back({apb_->post(false, kApbRegs + kRegStatus, 0, 0), kRegStatus, true});

  if (triple_)
    note("recovery: %s alarm, divergence in main core cycle %lu, donor at step %lu, newest checkpoint at step %lu",
         third_alarm ? "third-core" : "main/checker", rollback.divergence, rollback.donor_step,
         tap_word(newest_.words, kArchStep));
  else
    note("rollback: alarm, target step %lu, horizon %lu", tap_word(newest_.words, kArchStep), rollback.horizon);
}

void Testbench::take_snapshot(int core) {
  static std::vector<const Probe *> signals[kMaxCores];
  static bool looked[kMaxCores] = {false, false, false};
  if (!looked[core]) {
    looked[core] = true;
    for (const char *name : kArchSignals) {
      const Probe *probe = probes_.find(core, name);
      if (!probe) fail("vpi: %s not found in core %d, so the restored state cannot be checked", name, core);
      signals[core].push_back(probe);
    }
  }
  Snapshot &snapshot = snapshot_[core];
  snapshot.cycle = cycle_;
  snapshot.words.assign(kArchWords, 0);
  for (int i = 0; i < kArchWords; i++)
    if (signals[core][i]) snapshot.words[i] = probes_.read(*signals[core][i]);
  snapshot.dtcm.clear();
  if (core == 0 && dtcm_.ready())
    for (uint32_t offset : rollbacks_.back().words) dtcm_.read(offset, snapshot.dtcm[offset]);
  snapshot.valid = true;
}

// the first event after the resume: the discarded stretch leaves the stream and the restore is checked
void Testbench::finish_rollback(const RetireEvent &first) {
  Rollback &rollback = rollbacks_.back();
  rollback.done = true;
  rollback.first_retire = cycle_;
  rollback.first_step = first.step;
  uint64_t target = tap_word(rollback.target.words, kArchStep);

  // in triple-core mode the step of the first event tells a forward recovery from a rollback
  if (triple_) {
    bool at_donor = first.step == rollback.donor_step, at_target = first.step == target;
    bool predicted = rollback.decided && rollback.minority >= 0;
    rollback.forward = at_donor && (!at_target || predicted);
    // a main core store or AMO whose merge write, two cycles after its request, falls in C or C+1
    bool main_writes = false;
    for (const auto &write : dmem_writes_)
      main_writes |= write.first + 3 >= rollback.divergence && write.first + 1 <= rollback.divergence;
    if (rollback.decided && predicted && !rollback.forward) {
      // a DTCM write of the outvoted main core can belong to an instruction at or before the recovery point
      if (rollback.minority == kCoreMain && main_writes) {
        note("recovery: rolled back after a main core DTCM write in the divergent stretch");
        rollback.fallback = 5;
        rollback.minority = -1;
      } else {
        fail("recovery: expected a forward recovery with the %s core outvoted, resumed at step %lu (donor %lu, "
             "newest checkpoint %lu)",
             core_name(rollback.minority), first.step, rollback.donor_step, target);
        rollback.minority = -1;
      }
    } else if (rollback.decided && !predicted && rollback.forward) {
      fail("recovery: expected a rollback (fallback %d), resumed at the donor's step %lu", rollback.fallback,
           first.step);
    } else if (!rollback.decided) {
      note("recovery: no vote seen for the alarm, taken as %s", rollback.forward ? "forward" : "rollback");
    }
    if (!rollback.decided && rollback.forward) rollback.minority = kCoreThird;
    if (rollback.forward) {
      finish_forward(rollback, first);
      return;
    }
  }
  note("rollback: first event after the resume at step %lu, %lu cycles after the alarm", first.step,
       cycle_ - rollback.alarm);
  if (first.step != target)
    fail("rollback: resumed at step %lu, the newest validated checkpoint is at step %lu", first.step, target);
  uint64_t target_pc = rollback.target.words.empty() ? kItcmBase : tap_word(rollback.target.words, 0);
  if (first.pc != target_pc)
    fail("rollback: first event after the resume at pc 0x%lx, the checkpoint pc is 0x%lx", first.pc, target_pc);

  // verified events of the discarded stretch must come back unchanged
  while (!trace_.empty() && trace_.back().step >= first.step) {
    const RetireEvent &event = trace_.back();
    if (event.cycle + 4 < rollback.alarm) replay_expect_[event.step] = event;

    // interrupt and debug entries near the first failed compare, the case of an interrupt meeting the alarm
    if (event.trap_kind >= 2 && event.cycle + 12 >= rollback.alarm)
      printf("coverage: %s entry at step %lu, %ld cycles from the alarm, %s\n",
             event.trap_kind == 2 ? "interrupt" : "debug", event.step, long(event.cycle) - long(rollback.alarm),
             event.cycle + 4 < rollback.alarm ? "verified" : "discarded");
    trace_.pop_back();
  }
  if (!replay_expect_.empty()) {
    size_t logged = 0;
    for (const auto &entry : replay_expect_) logged += entry.second.input_read || entry.second.trap_kind >= 2;
    note("rollback: %zu verified events from step %lu to be re-executed", replay_expect_.size(),
         replay_expect_.begin()->first);
    printf("coverage: %zu replay log events in the re-executed stretch\n", logged);
  }

  // an interrupt entry just before the target's tap, which the replay position must leave out
  for (auto event = trace_.rbegin(); event != trace_.rend(); ++event)
    if (event->trap_kind >= 2) {
      if (event->cycle + 8 >= rollback.target.tap_cycle && rollback.target.tap_cycle)
        printf("coverage: %s entry at step %lu, %lu cycles before the tap of the target\n",
               event->trap_kind == 2 ? "interrupt" : "debug", event->step, rollback.target.tap_cycle - event->cycle);
      break;
    }

  // registers from the stream, dtcm by unwinding the model's own journal
  for (uint64_t &value : gpr_) value = 0;
  for (const RetireEvent &event : trace_)
    if (event.rd) gpr_[event.rd] = event.value;
  for (int i = 0; i < 32; i++) restore_gpr_[i] = gpr_[i];
  while (!journal_.empty() && journal_.back().step >= first.step) {
    dtcm_model_[journal_.back().offset] = journal_.back().old;
    journal_.pop_back();
  }

  // the own comparison starts again with the resumed cores
  diverged_ = false;
  main_history_.clear();
  checker_history_.clear();
  third_stopped_ = false;
  main_compare_stop_ = 0;

  check_restore(0);
  checker_check_at_ = cycle_ + 2;
  if (triple_) third_check_at_ = cycle_ + 4;

  // the host acknowledges the recovered fault, so the reaction timer does not expire in long tests
  status_reads_.push_back({apb_->post(false, kApbRegs + kRegStatus, 0, 0), kRegStatus, false});
  apb_->post(true, kApbRegs + kRegFaultAck, 1, 0xF);
  last_fault_ack_ = cycle_;
  trigger("resume", rollbacks_.size());
}

// The recovery point is the donor's state, so nothing before it is executed again. When the main core
// is outvoted, its events from the divergent cycle on are replaced by the donor's.
void Testbench::finish_forward(Rollback &recovery, const RetireEvent &first) {
  int donor = donor_of(recovery);
  note("forward: first event after the resume at step %lu, %lu cycles after the alarm, %s core outvoted, %s core donor",
       first.step, cycle_ - recovery.alarm, core_name(recovery.minority), core_name(donor));
  while (!trace_.empty() && trace_.back().step >= first.step) trace_.pop_back();
  if (recovery.minority == kCoreMain)
    while (!trace_.empty() && trace_.back().cycle >= recovery.divergence) trace_.pop_back();
  uint64_t keep = trace_.empty() ? 0 : trace_.back().step + 1;
  while (!journal_.empty() && journal_.back().step >= keep) {
    dtcm_model_[journal_.back().offset] = journal_.back().old;
    journal_.pop_back();
  }
  for (uint64_t &value : gpr_) value = 0;
  for (const RetireEvent &event : trace_)
    if (event.rd) gpr_[event.rd] = event.value;

  // the donor's events up to the recovery point, checked against the compared ones of the main core
  auto donor_event = [&](uint64_t step) -> const RetireEvent * {
    for (auto it = recent_[donor].rbegin(); it != recent_[donor].rend(); ++it)
      if (it->step == step && it->cycle <= recovery.alarm) return &*it;
    return nullptr;
  };
  for (const RetireEvent &event : trace_) {
    if (event.step + 8 < first.step) continue;
    const RetireEvent *other = donor_event(event.step);
    if (other && !same_event(*other, event))
      fail("forward: %s core event at step %lu (pc 0x%lx) differs from the compared main core event (pc 0x%lx)",
           core_name(donor), event.step, other->pc, event.pc);
  }
  for (uint64_t step = keep; step < first.step; step++) {
    const RetireEvent *found = donor_event(step);
    if (!found) {
      fail("forward: the %s core's event at step %lu was not seen before the alarm", core_name(donor), step);
      break;
    }
    RetireEvent event = *found;
    apply_event(event);
    trace_.push_back(event);
  }
  for (int i = 0; i < 32; i++) restore_gpr_[i] = gpr_[i];

  diverged_ = false;
  main_history_.clear();
  checker_history_.clear();
  third_stopped_ = false;
  main_compare_stop_ = 0;
  check_restore(0);
  checker_check_at_ = cycle_ + 2;
  third_check_at_ = cycle_ + 4;

  // The recovery point becomes the newest checkpoint, and nothing before it is unwound again. A point at
  // the step of the newest checkpoint reuses it and is not validated again.
  if (first.step != tap_word(newest_.words, kArchStep)) {
    Checkpoint point{cycle_, std::vector<uint64_t>(kTapWords, 0), false};
    point.words[0] = snapshot_[kCoreMain].words.empty() ? first.pc : snapshot_[kCoreMain].words[0];
    for (int i = 32; i < kArchWords && !snapshot_[kCoreMain].words.empty(); i++)
      point.words[i - 31] = snapshot_[kCoreMain].words[i];
    point.words[kArchStep - 31] = first.step;
    point.counted = false;
    newest_ = point;
    validated_.push_back(point);
  }
  pending_taps_.clear();
  retired_since_validation_ = 0;
  size_t freed = 0;
  while (freed < journal_.size() && journal_[freed].step < first.step) freed++;
  journal_.erase(journal_.begin(), journal_.begin() + long(freed));
  freed = 0;
  while (freed < dmem_writes_.size() && dmem_writes_[freed].first < cycle_) freed++;
  dmem_writes_.erase(dmem_writes_.begin(), dmem_writes_.begin() + long(freed));

  status_reads_.push_back({apb_->post(false, kApbRegs + kRegStatus, 0, 0), kRegStatus, false});
  apb_->post(true, kApbRegs + kRegFaultAck, 1, 0xF);
  last_fault_ack_ = cycle_;
  trigger("resume", rollbacks_.size());
}

void Testbench::check_restore(int core) {
  const Rollback &rollback = rollbacks_.back();
  Snapshot &snapshot = snapshot_[core];
  const char *who = core_name(core);
  if (!snapshot.valid) {
    fail("rollback: no state of the %s core was sampled before its resume", who);
    return;
  }
  if (core == 0 && !rollback.resume)
    note("rollback: no halt seen, restored state sampled in cycle %lu", snapshot.cycle);
  const std::vector<uint64_t> &tap = rollback.target.words;
  bool reset_image = tap.empty();
  int wrong = 0;
  for (int i = 1; i < kArchWords && wrong < 8; i++) {
    uint64_t want = 0;
    if (i < 32) {
      want = restore_gpr_[i];
    } else if (rollback.forward) {
      // the main core's words other than the step come from the donor, every core must hold the same
      if (i == kArchMcycle || (core == kCoreMain && i != kArchStep)) continue;
      want = core == kCoreMain ? rollback.first_step : snapshot_[kCoreMain].words[i];
    } else if (reset_image) {
      want = i == kArchMode ? kPrivMachine : i == kArchMstatus ? kResetMstatus : i == kArchDcsr ? kResetDcsr : 0;
    } else {
      want = tap_word(tap, i);
    }
    uint64_t seen = snapshot.words[i];
    bool inhibit = (tap_word(tap, kArchMcountinhibit) & 1) != 0;
    bool ok = seen == want;
    if (i == kArchMcycle && !inhibit) ok = seen >= want && seen <= want + (snapshot.cycle - rollback.alarm);
    if (!ok) {
      std::string name = i < 32 ? "x" + std::to_string(i) : kArchNames[i - 32];
      fail("rollback: %s core %s is 0x%lx in cycle %lu after the restore, the checkpoint holds 0x%lx", who,
           name.c_str(), seen, snapshot.cycle, want);
      wrong++;
    }
  }
  if (core != 0) {
    (core == kCoreChecker ? checker_check_at_ : third_check_at_) = 0;
    if (!wrong) note("rollback: %s core state equals the %s", who, rollback.forward ? "recovery point" : "checkpoint");
    return;
  }

  // every dtcm word written since the checkpoint holds its value at the checkpoint again
  if (!dtcm_.ready()) {
    fail("rollback: the dtcm cannot be read through vpi, so the unwind is not checked");
    return;
  }
  size_t checked = 0;
  for (const auto &entry : snapshot.dtcm) {
    bool rewritten = false;
    for (const auto &write : dmem_writes_)
      if (write.second == entry.first && write.first > rollback.alarm && write.first <= snapshot.cycle)
        rewritten = true;
    if (rewritten) continue;
    uint64_t want = dtcm_model_.count(entry.first) ? dtcm_model_[entry.first] : 0;
    checked++;
    if (entry.second != want && wrong++ < 8)
      fail("rollback: dtcm word 0x%08lx is 0x%lx after the unwind, the checkpoint holds 0x%lx",
           kDtcmBase + entry.first, entry.second, want);
  }
  note("rollback: %s core state and %zu dtcm words equal the checkpoint", who, checked);
}

// every event of the main core: rollback, re-execution and the architectural model
void Testbench::retire_event(RetireEvent &event) {
  // the resume shows as the first event after the halt of the rollback, or as a step count that goes back
  if (!rollbacks_.empty() && !rollbacks_.back().done) {
    const Rollback &rollback = rollbacks_.back();
    bool after_halt = rollback.resume && cycle_ > rollback.resume;
    bool back = !trace_.empty() && event.step <= trace_.back().step;
    if ((after_halt || back) && !safe_state_seen_) finish_rollback(event);
  }

  auto expected = replay_expect_.find(event.step);
  if (expected != replay_expect_.end()) {
    if (!same_event(expected->second, event))
      fail("replay: step %lu re-executed as pc 0x%lx insn 0x%08x rd x%d 0x%lx trap %d/%d, first as pc 0x%lx insn "
           "0x%08x rd x%d 0x%lx trap %d/%d",
           event.step, event.pc, event.insn, event.rd, event.value, event.trap_kind, event.cause, expected->second.pc,
           expected->second.insn, expected->second.rd, expected->second.value, expected->second.trap_kind,
           expected->second.cause);
    else if (event.trap_kind >= 2 && ++replayed_traps_ && event.minstret != expected->second.minstret)
      fail("replay: %s at step %lu replayed with minstret %lu, taken first with %lu",
           event.trap_kind == 2 ? "interrupt" : "debug entry", event.step, event.minstret, expected->second.minstret);
    replay_expect_.erase(expected);
  }
  if (!replay_expect_.empty() && replay_expect_.begin()->first < event.step)
    while (!replay_expect_.empty() && replay_expect_.begin()->first < event.step) {
      const RetireEvent &lost = replay_expect_.begin()->second;
      fail("replay: verified event at step %lu (pc 0x%lx, trap %d/%d) was not re-executed", lost.step, lost.pc,
           lost.trap_kind, lost.cause);
      replay_expect_.erase(replay_expect_.begin());
    }
  if (event.trap_kind == 0) trigger("since", ++retired_since_validation_);
  bool first_after_resume = !rollbacks_.empty() && rollbacks_.back().first_retire == cycle_;
  apply_event(event);
  if (first_after_resume) rollbacks_.back().first_is_device = event.device;
}

// registers and dtcm follow the stream; device accesses are noted for the bus check
void Testbench::apply_event(RetireEvent &event) {
  RetireEvent &stored = event;
  MemoryAccess access = decode_access(event.insn, gpr_);
  if (access.valid && event.trap_kind == 0 && on_axi(access.addr)) {
    stored.device = true;
    stored.device_write = access.store;
    stored.device_addr = access.addr;
    stored.device_size = access.size;
    stored.device_data = access.data;
  } else if (event.trap_kind == 1 && (event.cause == 5 || event.cause == 7) && on_axi(event.tval) &&
             !access.amo && !access.lr && !access.sc) {
    stored.device = true;
    stored.device_write = event.cause == 7;
    stored.device_addr = event.tval;
    stored.device_size = access.size;
    stored.device_data = access.data;
  }
  stored.gated = access.valid && event.trap_kind == 0 && !access.amo && !access.lr && !access.sc &&
                 (on_axi(access.addr) || (access.addr >= kRegsBase && access.addr < kRegsBase + 0x1000));
  if (event.trap_kind == 0 && access.valid && access.store && in_dtcm(access.addr)) {
    bool performs = !access.sc || event.value == 0;
    if (performs) {
      uint32_t offset = uint32_t(access.addr - kDtcmBase) & ~7u;
      int shift = int(access.addr & 7) * 8;
      uint64_t mask = (access.size >= 3 ? ~0ull : (1ull << (8 << access.size)) - 1) << shift;
      uint64_t old = dtcm_model_.count(offset) ? dtcm_model_[offset] : 0;
      uint64_t data = access.data;
      if (access.amo) data = amo_result(access.amo_op, access.size, (old & mask) >> shift, access.data);
      journal_.push_back({event.step, offset, old});
      dtcm_model_[offset] = (old & ~mask) | ((data << shift) & mask);
    }
  }
  if (event.rd) gpr_[event.rd] = event.value;
}

// each axi transaction is a device access of the verified stream, issued once and in order
void Testbench::check_device_stream() {
  const std::vector<AxiAccess> &log = axi_->log();
  size_t next = 0;
  for (const RetireEvent &event : trace_) {
    if (!event.device) continue;
    bool match = next < log.size() && log[next].write == event.device_write && log[next].addr == event.device_addr;
    if (event.trap_kind == 0) {
      if (!match || log[next].size != event.device_size ||
          (event.device_write && log[next].data != event.device_data)) {
        fail("bus: retired device %s of 0x%lx at step %lu is not AXI transaction %zu of %zu",
             event.device_write ? "store" : "load", event.device_addr, event.step, next, log.size());
        return;
      }
      next++;
    } else if (match) {
      next++;
    }
  }
  if (next != log.size()) {
    const AxiAccess &extra = log[next];
    fail("bus: AXI %c 0x%08x at cycle %lu is not a device access of the verified retired stream",
         extra.write ? 'W' : 'R', extra.addr, extra.cycle);
  }
}

// rollback outcome in the status registers, compared with the rollbacks seen on the retire port
void Testbench::check_rollback_status() {
  uint32_t count = apb_read(kApbRegs + kRegRollbackCount);
  uint32_t alarms = apb_read(kApbRegs + kRegAlarmCount);
  uint32_t last = apb_read(kApbRegs + kRegLastRecovery);
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  size_t completed = 0, forward = 0;
  for (const Rollback &rollback : rollbacks_) (rollback.forward ? forward : completed) += rollback.done;
  if (count != completed)
    fail("status: ROLLBACK_COUNT %u, the retire port shows %zu completed rollbacks", count, completed);
  if (alarms != episodes_.size() + third_episodes_.size())
    fail("status: ALARM_COUNT %u, the testbench saw %zu divergences", alarms, episodes_.size() + third_episodes_.size());
  if (options_.expect_rollbacks >= 0 && completed != size_t(options_.expect_rollbacks))
    fail("rollback: %zu rollbacks completed, expected %d", completed, options_.expect_rollbacks);
  if (options_.expect_recoveries >= 0 && completed + forward != size_t(options_.expect_recoveries))
    fail("recovery: %zu recoveries completed, expected %d", completed + forward, options_.expect_recoveries);
  if (options_.expect_forward >= 0 && forward != size_t(options_.expect_forward))
    fail("forward: %zu forward recoveries completed, expected %d", forward, options_.expect_forward);
  if (status & (1u << kStatusRollback | 1u << kStatusReplay | 1u << kStatusForward))
    fail("status: STATUS 0x%08x shows a recovery or replay at the end", status);
  if (triple_build_) check_forward_status();
  if (!replay_expect_.empty())
    fail("replay: %zu verified events never re-executed, first at step %lu", replay_expect_.size(),
         replay_expect_.begin()->first);
  for (const Rollback &rollback : rollbacks_)
    if (!rollback.done) fail("rollback: alarm at cycle %lu never resumed", rollback.alarm);
  if (replayed_traps_) printf("coverage: %lu interrupt or debug entries replayed at their step\n", replayed_traps_);
  if (options_.expect_quiet_replay && taps_in_replay_)
    fail("replay: %lu checkpoints were taken before the horizon, so the replay log grew during replay",
         taps_in_replay_);
  if (!completed && !forward) return;
  const Rollback &newest = rollbacks_.back();
  uint64_t measured = newest.first_retire - newest.alarm;
  printf("recovery: %lu cycles from alarm to first retirement, LAST_RECOVERY %u\n", measured, last);
  if (last > kRecoveryLimit) fail("status: LAST_RECOVERY %u exceeds %u", last, kRecoveryLimit);
  if (!newest.first_is_device && last != measured)
    fail("status: LAST_RECOVERY %u, the retire port shows %lu cycles from the alarm to the first retirement", last,
         measured);
}

void Testbench::trigger(const std::string &kind, uint64_t count) {
  for (Injection &injection : injections_)
    if (!injection.armed && injection.trigger == kind && injection.count == count) {
      injection.armed = true;
      injection.cycle = cycle_ + (injection.delay ? injection.delay : 1);
    }
  for (Pulse &pulse : pulses_)
    if (!pulse.armed && pulse.trigger == kind && pulse.count == count) {
      pulse.armed = true;
      pulse.start = cycle_ + (pulse.delay ? pulse.delay : 1);
    }
}

// checkpoints against the device accesses and the counters
void Testbench::check_checkpoints() {
  // the recovery point of a forward recovery is validated without counting
  uint32_t count = apb_read(kApbRegs + kRegCkptCount);
  uint32_t counted = 0;
  for (const Checkpoint &checkpoint : validated_) counted += checkpoint.counted;
  if (count != counted)
    fail("checkpoint: CKPT_COUNT %u, the state tap shows %u validated checkpoints", count, counted);
  if (!validated_.empty())
    printf("freeze: longest %lu cycles over %zu checkpoints\n", longest_freeze_, validated_.size());
  std::map<uint64_t, const Checkpoint *> by_step;
  for (const Checkpoint &checkpoint : validated_) {
    uint64_t step = tap_word(checkpoint.words, kArchStep);
    if (by_step.count(step)) fail("checkpoint: two validated checkpoints at step %lu", step);
    by_step[step] = &checkpoint;
  }

  // every device access waits for the checkpoint at its own step, its own or a periodic one reused
  uint64_t reused = 0, missing = 0;
  for (const RetireEvent &event : trace_) {
    if (!event.gated) continue;
    auto found = by_step.find(event.step);
    if (found == by_step.end()) {
      if (!validated_.empty() && missing++ < 4)
        fail("checkpoint: device access at step %lu (pc 0x%lx) has no validated checkpoint at its step", event.step,
             event.pc);
      continue;
    }
    if (found->second->tap_cycle > event.cycle)
      fail("checkpoint: device access at step %lu retired before its checkpoint was tapped", event.step);
    if (!found->second->device_presented) reused++;
  }
  if (validated_.empty() && !trace_.empty()) note("checkpoint: no state tap seen, checkpoint checks not applied");
  if (reused) printf("coverage: %lu device accesses reused a periodic checkpoint\n", reused);
  if (reused_taps_) note("checkpoint: %lu taps at the step of the newest checkpoint, taken as reuse", reused_taps_);
  if (options_.expect_reuse && !reused) fail("coverage: no device access reused a periodic checkpoint");
  if (options_.expect_invalid_tap && !invalidated_taps_) fail("coverage: no tap was invalidated by an alarm");

  // a tap at a given pc, such as before a waiting instruction
  if (!options_.expect_tap_at.empty()) {
    std::string text = options_.expect_tap_at;
    size_t dots = text.find("..");
    auto address = [&](const std::string &name) -> uint64_t {
      if (name[0] != '@') return parse_number(name);
      if (!elf_.symbols.count(name.substr(1))) fail("checkpoint: no symbol %s in the program", name.c_str());
      return elf_.symbols[name.substr(1)];
    };
    uint64_t first = address(text.substr(0, dots));
    uint64_t last = dots == std::string::npos ? first : address(text.substr(dots + 2));
    bool seen = false;
    for (const Checkpoint &checkpoint : validated_) {
      uint64_t pc = tap_word(checkpoint.words, 0);
      seen |= pc >= first && pc <= last;
    }
    if (!seen) fail("checkpoint: no validated tap with its pc from 0x%lx to 0x%lx", first, last);
  }
}

// FORWARD_STATUS and the forward recovery counters against the recoveries seen on the retire port
void Testbench::check_forward_status() {
  uint32_t counts[kMaxCores] = {0, 0, 0};
  int minority = 3, fallback = 0;
  std::string minorities;
  for (const Rollback &recovery : rollbacks_) {
    if (!recovery.done) continue;
    if (recovery.forward) {
      counts[recovery.minority]++;
      minority = recovery.minority;
      minorities += std::string(minorities.empty() ? "" : ",") + core_name(recovery.minority);
    } else if (triple_) {
      fallback = recovery.fallback;
    }
  }
  if (options_.expect_fallback >= 0) fallback = options_.expect_fallback;
  if (!options_.expect_minority.empty() && minorities != options_.expect_minority)
    fail("forward: outvoted cores %s, expected %s", minorities.empty() ? "(none)" : minorities.c_str(),
         options_.expect_minority.c_str());
  uint32_t status = apb_read(kApbRegs + kRegForwardStatus);
  if (int(status & 3) != minority)
    fail("status: FORWARD_STATUS.MINORITY %u, expected %d", status & 3, minority);
  int seen = int((status >> 4) & 7);
  if (fallback < 0 ? seen == 0 : seen != fallback)
    fail("status: FORWARD_STATUS.FALLBACK %d, expected %s%d", seen, fallback < 0 ? "a reason other than " : "",
         fallback < 0 ? 0 : fallback);
  for (int core = 0; core < kMaxCores; core++) {
    uint32_t value = apb_read(kApbRegs + kRegForwardCount + 4 * uint32_t(core));
    if (value != counts[core])
      fail("status: FORWARD_COUNT of the %s core %u, expected %u", core_name(core), value, counts[core]);
  }
  if (minorities.size()) printf("forward: outvoted cores %s\n", minorities.c_str());
}
