#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcw_recovery.h"
#include "Vcw_recovery___024root.h"
#include "bus_tb.h"
#include "rb_model.h"
#include "tcm_model.h"
#include "verilated.h"

namespace {

const int kGprs = 32;
const int kTapWords = 27;
const uint32_t kBootAddr = 0x80000000u;
const int kReplayDepth = 64;
const unsigned kTrapInterrupt = 2;
const unsigned kCauseTimer = 7;
// an input read waits in writeback, so the hold of the cycle before its retire port cycle holds
// it, and an interrupt is taken in memory two cycles before; input reads are three cycles apart
const uint64_t kReadSpacing = 3;

tcm::Secded secded;

uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return x;
}

// architectural state of the stand-in core at an instruction boundary
struct ArchState {
  uint64_t step = 0;
  std::vector<uint64_t> gpr = std::vector<uint64_t>(kGprs, 0);
  std::vector<uint64_t> tap = std::vector<uint64_t>(kTapWords, 0);
  uint32_t undo_count = 0;
};

struct RetireEvent {
  bool valid = false;
  uint64_t step = 0;
  int rd = 0;
  uint64_t data = 0;
  bool input_read = false;
  unsigned trap_kind = 0;
  unsigned trap_cause = 0;
};

struct UndoEntry {
  bool valid = false;
  uint32_t addr = 0;
  uint64_t data = 0;
};

// main core, comparator delay, gate and tcm stand-ins around the recovery subsystem
class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcw_recovery> dut;
  TestLog* log;
  uint64_t cycle = 0;
  std::mt19937 rng;

  // core
  ArchState arch;
  bool split = false;
  uint32_t interval = 256;
  bool unwind_stalls = true;
  uint64_t horizon_at_alarm = 0;
  bool halted = false;
  int halted_for = 0;
  int freeze = 0;
  bool tap_now = false;
  bool store_every = false;
  int store_period = 0;
  bool pause = false;
  std::deque<RetireEvent> delay = std::deque<RetireEvent>(2);
  std::vector<UndoEntry> undo;
  std::deque<UndoEntry> appends = std::deque<UndoEntry>(2);
  std::map<uint64_t, ArchState> taps;
  ArchState validated;
  uint64_t last_tap_step = 0;
  std::map<uint64_t, uint64_t> retired_at;
  bool alarm = false;
  bool safe = false;
  bool quiesce = false;

  // triple-core mode: the vote two cycles after the alarm (1 agrees with the main core, 2 with the
  // checker), the state after each cycle for the donor, the cycle each store retired, and the cycle
  // in which each core took its last restore word
  bool triple = false;
  int vote = 0;
  std::map<uint64_t, ArchState> arch_after;
  std::map<uint64_t, RetireEvent> event_at;
  std::vector<uint64_t> store_retired;
  uint64_t last_word[3] = {0, 0, 0};
  bool last_seen[3] = {false, false, false};
  uint64_t mcycle_restored = 0;
  int forwards = 0;
  int minority = -1;
  int fallbacks = 0;
  std::vector<uint64_t> taps_at;

  // asynchronous events of the program by step, and the core's view of the replay log hold
  std::set<uint64_t> read_steps;
  std::set<uint64_t> irq_steps;
  bool ignore_ckpt_req = false;
  bool hold_d1 = false;
  bool hold_d2 = false;
  bool read_seen = false;
  uint64_t last_read_cycle = 0;
  bool lost_seen = false;

  // tcm stand-in: with a period the unwind port is ready one cycle in that many, and never inside
  // the hold window
  int ready_period = 0;
  uint64_t hold_from = 0;
  uint64_t hold_to = 0;

  // after the resume the core first waits this long in a wfi, or for a device response
  int hold_left = 0;
  bool hold_rsp = false;
  bool hold_now = false;

  // gate stand-in
  bool gate_req = false;
  bool rec_valid = false;
  uint32_t rec_tag = 0;
  bool armed = false;

  // observations
  std::vector<UndoEntry> unwound;
  std::vector<uint64_t> unwound_at;
  std::vector<uint64_t> held_at;
  std::vector<uint64_t> restore_at;
  std::vector<uint64_t> replay_start_at;
  uint64_t escalation_cycle = 0;
  uint64_t stop_cycle = 0;
  int limit_reports = 0;
  int uncorr_reports = 0;
  std::vector<int> restore_index;
  std::vector<uint64_t> restore_data;
  int restore_bad = 0;
  int flushes = 0;
  size_t undo_at_flush = 0;
  int validations = 0;
  int arms = 0;
  uint32_t arm_tag = 0;
  int ckpt_done = 0;
  uint32_t ckpt_tag = 0;
  int recovered = 0;
  uint32_t recovery_time = 0;
  int escalated = 0;
  int replay_cycles = 0;
  int ckpt_reqs = 0;
  int halt_cycles = 0;
  int excluded = 0;
  uint64_t alarm_cycle = 0;
  uint64_t first_retire = 0;
  bool resumed = false;

  Bench(TestLog* test_log, uint32_t seed) : log(test_log), rng(seed) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->fatalOnError(false);
    dut.reset(new Vcw_recovery(context.get()));
    dut->clk = 0;
    dut->rst_n = 1;
    dut->por_rst_n = 1;
    dut->eval();
  }

  ~Bench() { dut->final(); }

  static void put64(uint32_t* words, int index, uint64_t value) {
    words[2 * index] = uint32_t(value);
    words[2 * index + 1] = uint32_t(value >> 32);
  }

  void fill_tap() { fill_tap(arch); }

  static void fill_tap(ArchState& state) {
    state.tap[0] = kBootAddr + 4 * state.step;
    for (int k = 1; k < kTapWords; k++) state.tap[k] = mix(state.step * 64 + k);
    // mode word: machine mode, step count
    state.tap[1] = 3;
    state.tap[2] = state.step;
  }

  // fold of a recovery point in restore order: pc, x1 to x31, then the rest of the tap
  static uint64_t point_sig(const ArchState& point) {
    uint64_t fold = 0;
    for (int i = 0; i < rb::kArchWords; i++) {
      uint64_t word = i == 0 ? point.tap[0] : i < kGprs ? point.gpr[i] : point.tap[i - kGprs + 1];
      fold ^= i == 0 ? word : (word << i) | (word >> (64 - i));
    }
    return fold;
  }

  // a core's signature folds its state of the cycle before, and its mcycle counts from the second
  // cycle after its last restore word
  uint64_t core_sig(int k) {
    if (!last_seen[k] || cycle < last_word[k] + 2) return mix(cycle * 3 + k);
    uint64_t fold = 0;
    for (size_t i = 0; i < restore_data.size() && i < size_t(rb::kArchWords); i++) {
      uint64_t word = restore_data[restore_data.size() - rb::kArchWords + i];
      if (i == 52) word += cycle - 2 - last_word[k];
      fold ^= i == 0 ? word : (word << i) | (word >> (64 - i));
    }
    return fold;
  }

  // third core frozen holding its outputs of the main core's cycle T-4, tapped on request
  void apply_triple() {
    dut->cfg_triple = triple;
    dut->cmp_third_alarm = 0;
    bool vote_cycle = triple && cycle == alarm_cycle + 2;
    dut->cmp_vote_main = vote_cycle && vote == 1;
    dut->cmp_vote_check = vote_cycle && vote == 2;
    dut->cmp_vote_split = 0;
    RetireEvent donor;
    ArchState point;
    if (triple && alarm_cycle != 0 && cycle >= alarm_cycle && cycle <= alarm_cycle + 3) {
      donor = event_at[alarm_cycle - 4];
      point = arch_after[alarm_cycle - 4];
      fill_tap(point);
    }
    dut->donor_ret_valid = donor.valid;
    dut->donor_ret_step = donor.step;
    dut->donor_ret_rd = donor.rd;
    dut->donor_ret_rd_we = donor.valid && donor.trap_kind == 0;
    dut->donor_ret_rd_data = donor.data;
    dut->donor_tap_valid = dut->rb_tap_donor;
    for (int k = 0; k < kTapWords; k++) put64(dut->donor_tap_data.data(), k, point.tap[k]);
    dut->main_sig_value = core_sig(0);
    dut->check_sig_value = core_sig(1);
    dut->third_sig_value = core_sig(2);

    // the partner's signature one program cycle after C, on the compare copy that the vote names
    bool ref_cycle = triple && alarm_cycle != 0 && cycle == alarm_cycle + 1;
    uint64_t ref = ref_cycle ? point_sig(point) : mix(cycle * 5 + 1);
    dut->main_sig_d2 = mix(cycle * 5 + 2);
    dut->main_sig_d4 = ref_cycle && vote == 1 ? ref : mix(cycle * 5 + 3);
    dut->check_sig_d2 = ref_cycle && vote == 2 ? ref : mix(cycle * 5 + 4);
    dut->restore_uncorr_third = 0;
  }

  void apply() {
    dut->func_quiesce = quiesce;
    dut->cfg_split = split;
    dut->cfg_ckpt_interval = interval;
    dut->cfg_boot_addr = kBootAddr;
    dut->safe_state = safe;
    dut->cmp_alarm = alarm;

    // old-data tap of a store accepted two cycles ago
    const UndoEntry& append = appends.front();
    dut->undo_valid = append.valid;
    dut->undo_addr = append.valid ? append.addr : 0;
    dut->undo_data = append.valid ? append.data : 0;
    dut->clk = 0;
    dut->eval();
    apply_triple();

    // retire port at the core and two cycles later at the comparator, a store only with a
    // free entry
    RetireEvent event;
    bool store = false;
    hold_now = resumed && first_retire == 0 && hold_left > 0;
    bool can_run = !halted && freeze == 0 && !tap_now && !pause && !hold_now;
    if (can_run) {
      store = store_every || (store_period > 0 && arch.step % store_period == 0);
      if (store && !dut->undo_ready) can_run = false;
    }
    bool read = read_steps.count(arch.step) != 0;
    bool irq = irq_steps.count(arch.step) != 0;
    if (can_run && read) {
      can_run = !hold_d1 && (!read_seen || cycle >= last_read_cycle + kReadSpacing);
    }
    if (can_run && irq) can_run = !hold_d2;
    if (can_run) {
      event.valid = true;
      event.step = arch.step;
      event.rd = irq ? 0 : int(arch.step % 31) + 1;
      event.data = irq ? 0 : mix(arch.step + 7);
      event.input_read = read;
      event.trap_kind = irq ? kTrapInterrupt : 0;
      event.trap_cause = irq ? kCauseTimer : 0;
    }
    dut->main_ret_valid = event.valid;
    dut->main_ret_step = event.step;
    dut->main_ret_input_read = event.input_read;
    dut->main_ret_trap_kind = event.trap_kind;
    dut->main_ret_trap_cause = event.trap_cause;
    dut->main_stat_idle = halted && halted_for > 2;
    dut->main_stat_wfi = hold_now && !hold_rsp;
    dut->main_ckpt_hold = freeze > 0 || tap_now;
    dut->main_ckpt_tap_valid = tap_now;
    if (tap_now) {
      fill_tap();
      for (int k = 0; k < kTapWords; k++) put64(dut->main_ckpt_tap_data.data(), k, arch.tap[k]);
    }
    const RetireEvent& late = delay.front();
    dut->cmp_ret_valid = late.valid;
    dut->cmp_ret_insn = late.valid && late.trap_kind == 0 ? 0x00000013 : 0;
    dut->cmp_ret_step = late.step;
    dut->cmp_ret_rd = late.rd;
    dut->cmp_ret_rd_we = late.valid && late.trap_kind == 0;
    dut->cmp_ret_rd_data = late.data;
    dut->cmp_ret_input_read = late.input_read;
    dut->cmp_ret_trap_kind = late.trap_kind;
    dut->cmp_ret_trap_cause = late.trap_cause;
    dut->restore_uncorr_main = 0;
    dut->restore_uncorr_check = 0;
    dut->gate_ckpt_req = gate_req;
    dut->gate_ckpt_wait = 0;
    dut->core_parked = 0;
    dut->gate_replay_armed = armed;
    dut->gate_rsp_wait = hold_now && hold_rsp;
    dut->gate_replay_mismatch = 0;
    dut->gate_rec_valid = rec_valid;
    dut->gate_rec_tag = rec_tag;
    dut->gate_rec_single = 0;
    dut->gate_rec_double = 0;
    dut->unwind_ready = !unwind_stalls || rng() % 4 != 0;
    if (ready_period > 0) dut->unwind_ready = cycle % ready_period == 0;
    if (cycle >= hold_from && cycle < hold_to) dut->unwind_ready = 0;
    pending_event = event;
    pending_store = store && event.valid;
  }

  RetireEvent pending_event;
  bool pending_store = false;

  void after_eval() {
    if (dut->rb_ckpt_req) ckpt_reqs++;
    hold_d2 = hold_d1;
    hold_d1 = dut->rb_input_hold;
    if (dut->rootp->cw_recovery__DOT__u_replay__DOT__lost_q) lost_seen = true;
    if (dut->unwind_valid && dut->unwind_ready) {
      unwound.push_back({true, uint32_t(dut->unwind_addr), uint64_t(dut->unwind_data)});
      unwound_at.push_back(cycle);
    }
    if (dut->unwind_valid && !dut->unwind_ready) held_at.push_back(cycle);
    if (dut->rootp->cw_recovery__DOT__replay_start) replay_start_at.push_back(cycle);
    if (dut->rootp->cw_recovery__DOT__rb_stop && stop_cycle == 0) stop_cycle = cycle;
    if (dut->flt_escalated && escalation_cycle == 0) escalation_cycle = cycle - 1;
    if (dut->flt_rb_limit) limit_reports++;
    if (dut->flt_log_uncorr) uncorr_reports++;
    if (dut->rb_restore_valid) restore_at.push_back(cycle);
    if (dut->rb_restore_valid) {
      uint64_t data = uint64_t(dut->rb_restore_code[0]) | (uint64_t(dut->rb_restore_code[1]) << 32);
      uint8_t check = uint8_t(dut->rb_restore_code[2] & 0xFF);
      tcm::Secded::Decoded d = secded.decode(data, check, dut->rb_restore_index);
      if (d.single || d.dbl) restore_bad++;
      restore_index.push_back(dut->rb_restore_index);
      restore_data.push_back(d.data);
    }
    if (dut->rb_flush) {
      flushes++;
      undo_at_flush = undo.size();
    }
    if (dut->stat_ckpt_valid) validations++;
    if (dut->gate_replay_arm) {
      arms++;
      arm_tag = dut->gate_replay_tag;
      armed = rec_valid && rec_tag == dut->gate_replay_tag;
    }
    if (dut->gate_ckpt_done) {
      ckpt_done++;
      ckpt_tag = dut->gate_ckpt_tag;
      // the access is committed with that tag
      rec_valid = true;
      rec_tag = dut->gate_ckpt_tag;
    } else if (dut->gate_rec_retire) {
      rec_valid = false;
    }
    if (dut->flt_recovered) recovered++;
    if (dut->flt_forward) {
      forwards++;
      minority = dut->stat_forward_minority;
    }
    if (dut->stat_fallback_event) fallbacks++;
    if (dut->rb_tap_donor) taps_at.push_back(cycle);
    if (dut->rb_restore_valid && dut->rb_restore_index == rb::kArchWords - 1) {
      for (int k = 0; k < 3; k++) {
        last_word[k] = cycle + 2 * k;
        last_seen[k] = true;
      }
    }
    if (dut->stat_recovery_valid) recovery_time = dut->stat_recovery_cycles;
    if (dut->flt_escalated) escalated++;
    if (dut->rb_replay_active) replay_cycles++;
    if (dut->rb_halt) halt_cycles++;
    // the recovery time leaves out a device wait, and a wfi wait once replay has ended
    if (hold_now && (hold_rsp || !dut->rb_replay_active)) excluded++;
    if (!split && dut->cmp_alarm) {
      log->check(!dut->rb_ckpt_req || !dut->stat_rollback, "cycle %lu request during rollback", cycle);
    }
  }

  void advance() {
    // core side effects of this cycle
    bool halt = dut->rb_halt;
    if (hold_now) hold_left--;
    event_at[cycle] = pending_event;
    if (pending_store) store_retired.push_back(cycle);
    if (pending_event.valid) {
      retired_at[pending_event.step] = cycle;
      if (pending_event.trap_kind == 0) arch.gpr[pending_event.rd] = pending_event.data;
      if (pending_event.input_read) {
        read_seen = true;
        last_read_cycle = cycle;
      }
      arch.step++;
      if (resumed && first_retire == 0) first_retire = cycle;
    }
    if (tap_now) {
      ArchState snap = arch;
      snap.undo_count = uint32_t(undo.size());
      taps[arch.step] = snap;
      last_tap_step = arch.step;
      tap_now = false;
    } else if (freeze > 0) {
      freeze--;
      if (freeze == 0) tap_now = true;
    }
    if (dut->rb_ckpt_req && !halt && !ignore_ckpt_req) freeze = 2;
    if (dut->stat_ckpt_valid) {
      validated = taps[last_tap_step];
    }
    if (dut->rb_restore_valid) {
      int index = restore_index.back();
      uint64_t data = restore_data.back();
      if (index >= 1 && index < kGprs) arch.gpr[index] = data;
      if (index == 33) arch.step = data;
    }
    if (dut->rb_flush) {
      freeze = 0;
      tap_now = false;
    }
    if (halt && !halted) halted_for = 0;
    if (!halt && halted) resumed = true;
    halted = halt;
    halted_for++;
    delay.push_back(pending_event);
    delay.pop_front();
    if (appends.front().valid) undo.push_back(appends.front());
    UndoEntry next;
    if (pending_store) {
      next.valid = true;
      next.addr = uint32_t(mix(pending_event.step) & 0x1FFF);
      next.data = mix(pending_event.step + 99);
    }
    appends.push_back(next);
    appends.pop_front();
    arch_after[cycle] = arch;
  }

  void tick() {
    apply();
    dut->clk = 0;
    dut->eval();
    after_eval();
    advance();
    dut->clk = 1;
    dut->eval();
    sva_check(context.get(), log, cycle);
    context->timeInc(1);
    cycle++;
  }

  void reset() {
    dut->rst_n = 0;
    dut->por_rst_n = 0;
    for (int i = 0; i < 3; i++) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      context->timeInc(1);
    }
    dut->rst_n = 1;
    dut->por_rst_n = 1;
    // the logs initialize their entries after reset
    for (int i = 0; i < 300 && !dut->undo_ready; i++) {
      pause = true;
      tick();
    }
    pause = false;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  // quiesce cycle, then the functional reset alone
  void functional_reset() {
    quiesce = true;
    tick();
    quiesce = false;
    dut->rst_n = 0;
    for (int i = 0; i < 2; i++) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      context->timeInc(1);
    }
    dut->rst_n = 1;
    safe = false;
  }

  // two bits of the data codeword of undo entry index, counted from the reset
  void flip_undo(size_t index) {
    auto& mem = dut->rootp->cw_recovery__DOT__u_undo__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    mem[index % 256][0] ^= (1u << 3) | (1u << 17);
  }

  void raise_alarm();
};

// the step after the newest event whose compare passed before the alarm
uint64_t expected_horizon(const Bench& b) {
  uint64_t horizon = 0;
  for (const auto& entry : b.retired_at) {
    if (entry.second + 4 < b.alarm_cycle) horizon = entry.first + 1;
  }
  return horizon;
}

void Bench::raise_alarm() {
  {
    alarm = true;
    alarm_cycle = cycle;
    horizon_at_alarm = expected_horizon(*this);
    tick();
    alarm = false;
  }
}

void clear_observations(Bench& b) {
  b.unwound.clear();
  b.restore_index.clear();
  b.restore_data.clear();
  b.restore_bad = 0;
  b.flushes = 0;
  b.arms = 0;
  b.recovered = 0;
  b.recovery_time = 0;
  b.escalated = 0;
  b.unwound_at.clear();
  b.held_at.clear();
  b.restore_at.clear();
  b.replay_start_at.clear();
  b.escalation_cycle = 0;
  b.stop_cycle = 0;
  b.limit_reports = 0;
  b.uncorr_reports = 0;
  b.replay_cycles = 0;
  b.excluded = 0;
  b.first_retire = 0;
  b.resumed = false;
}

void check_rollback(TestLog& log, Bench& b, const ArchState& target, uint64_t horizon) {
  size_t undo_before = b.undo_at_flush;
  log.check(b.flushes == 1, "flushes %d", b.flushes);
  log.check(b.restore_index.size() == size_t(rb::kArchWords), "restored %zu words",
            b.restore_index.size());
  log.check(b.restore_bad == 0, "%d restore codewords flagged", b.restore_bad);
  for (size_t i = 0; i < b.restore_index.size() && i < size_t(rb::kArchWords); i++) {
    int index = b.restore_index[i];
    uint64_t want = index == 0 ? target.tap[0]
                    : index < kGprs ? target.gpr[index]
                                    : target.tap[index - kGprs + 1];
    log.check(index == int(i) && b.restore_data[i] == want,
              "restore word %zu index %d data %016lx expected %016lx", i, index, b.restore_data[i],
              want);
  }
  // every store after the target's boundary, newest first
  size_t expect = undo_before - target.undo_count;
  log.check(b.unwound.size() == expect, "unwound %zu entries expected %zu", b.unwound.size(),
            expect);
  for (size_t i = 0; i < b.unwound.size() && i < expect; i++) {
    const UndoEntry& want = b.undo[undo_before - 1 - i];
    log.check(b.unwound[i].addr == want.addr && b.unwound[i].data == want.data,
              "unwind write %zu addr %x data %016lx expected %x %016lx", i, b.unwound[i].addr,
              b.unwound[i].data, want.addr, want.data);
  }
  log.check(b.recovered == 1 && b.escalated == 0, "recovered %d escalated %d", b.recovered,
            b.escalated);
  log.check(b.first_retire > b.alarm_cycle &&
                b.recovery_time == uint32_t(b.first_retire - b.alarm_cycle - b.excluded),
            "recovery time %u, F - T is %lu with %d cycles left out", b.recovery_time,
            b.first_retire - b.alarm_cycle, b.excluded);
  log.check(b.recovery_time <= uint32_t(rb::kLimit), "recovery time %u over the limit",
            b.recovery_time);
  bool replay = target.step < horizon;
  log.check((b.replay_cycles > 0) == replay, "replay active %d cycles, target %lu horizon %lu",
            b.replay_cycles, target.step, horizon);
  log.check(b.arch.step >= target.step, "core resumed at step %lu below %lu", b.arch.step,
            target.step);
}

// waits for a validated checkpoint with nothing stored after it
void settle_on_checkpoint(Bench& b) {
  int before = b.validations;
  for (int i = 0; i < 3000 && b.validations == before; i++) b.tick();
}

void test_entries(TestLog& log, uint32_t seed, int entries) {
  log.begin("recovery_undo_" + std::to_string(entries));
  Bench b(&log, seed);
  // the full log measures the recovery time with the unwind port always ready
  b.unwind_stalls = entries < 256;
  b.reset();
  settle_on_checkpoint(b);
  // a long interval from here, so the undo log reaches its high-water mark first
  b.interval = 4096;
  int validations = b.validations;
  b.store_every = true;
  for (int i = 0; i < 2000; i++) {
    size_t since = b.undo.size() - b.validated.undo_count;
    if (since >= size_t(entries)) break;
    b.tick();
  }
  b.store_every = false;
  size_t undo_before = b.undo.size();
  log.check(undo_before - b.validated.undo_count == size_t(entries), "%zu entries since the target",
            undo_before - b.validated.undo_count);
  ArchState target = b.validated;
  int later = b.validations - validations;
  clear_observations(b);
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(20);
  uint64_t horizon = b.horizon_at_alarm;
  // a high-water tap taken after the target is dropped by the alarm, so nothing else became the target
  log.check(later == 0, "%d validations after the target", later);
  check_rollback(log, b, target, horizon);
  std::printf("  undo entries %d: recovery time %u cycles\n", entries, b.recovery_time);
  b.run(600);
  log.check(b.escalated == 0, "escalation after the rollback");
  log.end();
}

void test_past_horizon(TestLog& log, uint32_t seed, bool at_horizon) {
  log.begin(at_horizon ? "recovery_past_horizon" : "recovery_replay");
  Bench b(&log, seed);
  b.reset();
  settle_on_checkpoint(b);
  if (!at_horizon) b.run(30);
  ArchState target = b.validated;
  clear_observations(b);
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(20);
  uint64_t horizon = b.horizon_at_alarm;
  log.check(at_horizon == (horizon == target.step), "horizon %lu target %lu", horizon, target.step);
  check_rollback(log, b, target, horizon);
  b.run(600);
  log.check(b.escalated == 0, "escalation after the rollback");
  log.end();
}

// the resumed core waits before its first retirement, in a wfi or for a device response
void test_outside_wait(TestLog& log, uint32_t seed, bool replay, bool rsp, int cycles,
                       int expect_excluded) {
  log.begin(std::string("recovery_") + (rsp ? "device" : "wfi") + "_wait" +
            (replay ? "_in_replay" : "_after_replay"));
  Bench b(&log, seed);
  b.reset();
  settle_on_checkpoint(b);
  if (replay) b.run(30);
  ArchState target = b.validated;
  clear_observations(b);
  b.hold_left = cycles;
  b.hold_rsp = rsp;
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(20);
  uint64_t horizon = b.horizon_at_alarm;
  log.check(replay == (target.step < horizon), "horizon %lu target %lu", horizon, target.step);
  log.check(b.excluded == expect_excluded, "%d cycles left out, expected %d", b.excluded,
            expect_excluded);
  check_rollback(log, b, target, horizon);
  std::printf("  recovery time %u cycles, F - T %lu\n", b.recovery_time,
              b.first_retire - b.alarm_cycle);
  b.run(600);
  log.check(b.escalated == 0, "escalation after the rollback");
  log.end();
}

void test_record_arm(TestLog& log, uint32_t seed) {
  log.begin("recovery_record_arm");
  Bench b(&log, seed);
  b.reset();
  settle_on_checkpoint(b);
  b.run(20);
  // device access: its own checkpoint, then the commit with that tag
  int done = b.ckpt_done;
  b.gate_req = true;
  b.tick();
  b.gate_req = false;
  for (int i = 0; i < 40 && b.ckpt_done == done; i++) b.tick();
  log.check(b.ckpt_done == done + 1, "gate checkpoint answered %d times", b.ckpt_done - done);
  uint32_t tag = b.ckpt_tag;
  b.run(3);
  clear_observations(b);
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.resumed; i++) b.tick();
  log.check(b.arms == 1 && b.arm_tag == tag && b.armed, "arms %d tag %x record %x armed %d", b.arms,
            b.arm_tag, tag, b.armed);
  log.check(b.dut->rb_irq_holdoff, "interrupts not held off while the record is armed");
  b.armed = false;
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(600);
  log.check(b.recovered == 1 && b.escalated == 0, "recovered %d escalated %d", b.recovered,
            b.escalated);

  // a later validation retires the record, so the next rollback does not arm it
  settle_on_checkpoint(b);
  b.run(10);
  clear_observations(b);
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.resumed; i++) b.tick();
  log.check(b.arms == 1 && !b.armed, "stale record armed");
  b.run(600);
  log.end();
}

// stores after a validated target until the undo log holds the given number of entries since it
ArchState stores_after_target(TestLog& log, Bench& b, int entries) {
  settle_on_checkpoint(b);
  b.interval = 4096;
  b.store_every = true;
  for (int i = 0; i < 2000; i++) {
    if (b.undo.size() - b.validated.undo_count >= size_t(entries)) break;
    b.tick();
  }
  b.store_every = false;
  log.check(b.undo.size() - b.validated.undo_count == size_t(entries), "%zu entries since the target",
            b.undo.size() - b.validated.undo_count);
  return b.validated;
}

// The unwind writes are the newest entries in order, and after the escalation cycle only the
// write held at that cycle completes. Returns the number of writes after it.
size_t check_stopped_unwind(TestLog& log, Bench& b) {
  size_t newest = b.undo_at_flush;
  for (size_t i = 0; i < b.unwound.size() && i < newest; i++) {
    const UndoEntry& want = b.undo[newest - 1 - i];
    log.check(b.unwound[i].addr == want.addr && b.unwound[i].data == want.data,
              "unwind write %zu addr %x data %016lx expected %x %016lx", i, b.unwound[i].addr,
              b.unwound[i].data, want.addr, want.data);
  }
  uint64_t stop = b.escalation_cycle;
  bool held = false;
  for (uint64_t cycle : b.held_at) held = held || cycle == stop;
  size_t after = 0;
  for (uint64_t cycle : b.unwound_at) after += cycle > stop;
  log.check(after == (held ? 1u : 0u), "%zu unwind writes after the escalation, held at it %d", after,
            held);
  for (uint64_t cycle : b.held_at) {
    log.check(cycle <= stop || held, "unwind write presented at %lu after the escalation", cycle);
  }
  for (uint64_t cycle : b.restore_at) {
    log.check(cycle <= stop, "restore word at %lu after the escalation", cycle);
  }
  log.check(b.stop_cycle == stop && b.escalated == 1 && b.recovered == 0,
            "stop at %lu escalation at %lu, escalated %d recovered %d", b.stop_cycle, stop,
            b.escalated, b.recovered);
  log.check(b.replay_cycles == 0 && b.arms == 0, "replay active %d cycles, %d arms", b.replay_cycles,
            b.arms);
  log.check(b.dut->rb_halt && b.dut->cmp_mask, "cores released after the escalation");
  return after;
}

// safe state, then the functional reset, after which no unwind write appears
void reset_after_escalation(TestLog& log, Bench& b) {
  b.run(2);
  b.safe = true;
  b.run(20);
  b.functional_reset();
  size_t writes = b.unwound.size();
  size_t held = b.held_at.size();
  b.ready_period = 0;
  b.hold_to = 0;
  b.run(100);
  log.check(b.unwound.size() == writes && b.held_at.size() == held && b.replay_cycles == 0,
            "unwind or replay after the functional reset");
}

void test_undo_uncorrectable(TestLog& log, uint32_t seed) {
  log.begin("recovery_undo_uncorrectable");
  Bench b(&log, seed);
  b.reset();
  ArchState target = stores_after_target(log, b, 40);
  size_t bad = target.undo_count + 15;
  b.flip_undo(bad);
  clear_observations(b);
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(40);

  // exactly the entries newer than the uncorrectable one are written back
  size_t newer = b.undo_at_flush - 1 - bad;
  log.check(b.unwound.size() == newer, "unwound %zu entries, %zu newer than the uncorrectable one",
            b.unwound.size(), newer);
  log.check(b.uncorr_reports == 1 && b.limit_reports == 0, "uncorrectable reports %d",
            b.uncorr_reports);
  check_stopped_unwind(log, b);
  std::printf("  uncorrectable entry with %zu newer ones: %zu unwind writes\n", newer, b.unwound.size());
  reset_after_escalation(log, b);
  log.end();
}

void test_limit_in_unwind(TestLog& log, uint32_t seed) {
  log.begin("recovery_limit_in_unwind");
  Bench b(&log, seed);
  b.reset();
  stores_after_target(log, b, 200);
  clear_observations(b);

  // the tcm takes one unwind write in four, and none around the escalation
  uint64_t stop = rb::limit_cycle(b.cycle);
  b.ready_period = 4;
  b.hold_from = stop - 2;
  b.hold_to = stop + 5;
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(40);

  log.check(b.escalation_cycle == stop && b.limit_reports == 1, "limit escalation at %lu, model %lu",
            b.escalation_cycle, stop);
  size_t after = check_stopped_unwind(log, b);
  log.check(after == 1 && b.unwound.size() < 200, "%zu of 200 entries written, %zu after the stop",
            b.unwound.size(), after);
  std::printf("  limit at T+%lu: %zu of 200 entries written, %zu after the escalation\n",
              stop - b.alarm_cycle, b.unwound.size(), after);
  reset_after_escalation(log, b);
  log.end();
}

// rollback held at the unwind so that it reaches the replay start after release_after cycles
void run_to_replay_start(TestLog& log, Bench& b, uint64_t release_after) {
  b.unwind_stalls = false;
  b.reset();
  b.run(30);
  stores_after_target(log, b, 20);
  b.run(30);
  clear_observations(b);
  b.hold_from = b.cycle;
  b.hold_to = b.cycle + release_after;
  b.raise_alarm();
  for (int i = 0; i < 1200 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(40);
}

void test_limit_at_replay_start(TestLog& log, uint32_t seed) {
  log.begin("recovery_limit_at_replay_start");
  uint64_t offset = 0;
  {
    Bench calibration(&log, seed);
    run_to_replay_start(log, calibration, 300);
    log.check(calibration.replay_start_at.size() == 1, "calibration replay starts %zu",
              calibration.replay_start_at.size());
    if (!calibration.replay_start_at.empty()) {
      offset = calibration.replay_start_at[0] - calibration.hold_to;
    }
  }
  Bench b(&log, seed);
  uint64_t stop = rb::limit_cycle(0);
  run_to_replay_start(log, b, stop - offset);
  stop += b.alarm_cycle;

  // the replay start falls in the escalation cycle and is ignored
  log.check(b.replay_start_at.size() == 1 && b.replay_start_at[0] == stop && b.escalation_cycle == stop,
            "replay start at %lu, escalation at %lu, model limit at %lu",
            b.replay_start_at.empty() ? 0 : b.replay_start_at[0], b.escalation_cycle, stop);
  log.check(b.validated.step < b.horizon_at_alarm, "target %lu at the horizon %lu", b.validated.step,
            b.horizon_at_alarm);
  log.check(b.limit_reports == 1 && b.unwound.size() == b.undo_at_flush - b.validated.undo_count,
            "limit reports %d, %zu entries unwound", b.limit_reports, b.unwound.size());
  log.check(b.restore_at.size() == size_t(rb::kArchWords), "restored %zu words", b.restore_at.size());
  check_stopped_unwind(log, b);
  std::printf("  replay start and limit escalation at T+%lu\n", stop - b.alarm_cycle);
  reset_after_escalation(log, b);
  log.end();
}

// A replay of a full replay log ends, and the input read behind its last event is already in
// writeback. The read must wait for the post-replay checkpoint instead of retiring into the full
// log, so that a later rollback to that checkpoint replays it.
void test_replay_full_hold(TestLog& log, uint32_t seed) {
  log.begin("recovery_replay_full_hold");
  Bench b(&log, seed);
  b.unwind_stalls = false;
  b.reset();
  settle_on_checkpoint(b);
  b.interval = 4096;

  // 63 reads fill the log to its hold level, an interrupt taken in the first hold cycle fills the
  // last entry, and the read two instructions later waits on the hold
  const int kReads = kReplayDepth - 1;
  uint64_t first = b.arch.step + 2;
  for (int i = 0; i < kReads; i++) b.read_steps.insert(first + 3 * uint64_t(i));
  uint64_t irq_step = first + 3 * uint64_t(kReads - 1) + 1;
  uint64_t waiting = irq_step + 3;
  b.irq_steps.insert(irq_step);
  b.read_steps.insert(waiting);

  // the core reaches no boundary while the log fills, so the high-water checkpoint waits
  b.ignore_ckpt_req = true;
  for (int i = 0; i < 2000 && b.arch.step < waiting; i++) b.tick();
  b.run(20);
  log.check(b.arch.step == waiting, "core at step %lu, expected to wait at %lu", b.arch.step,
            waiting);
  ArchState target = b.validated;
  log.check(target.step < first, "target step %lu after the first read %lu", target.step, first);
  log.check(!b.lost_seen, "replay entry lost while filling the log");
  b.ignore_ckpt_req = false;

  // the first rollback replays every entry, then the waiting read must not retire into the full log
  clear_observations(b);
  b.raise_alarm();
  uint64_t horizon = b.horizon_at_alarm;
  log.check(horizon == waiting, "horizon %lu expected %lu", horizon, waiting);
  for (int i = 0; i < 2000 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(20);
  check_rollback(log, b, target, horizon);
  for (int i = 0; i < 2000 && b.retired_at.count(waiting) == 0; i++) b.tick();
  b.run(20);
  log.check(b.retired_at.count(waiting) != 0, "read at step %lu never retired", waiting);
  log.check(!b.lost_seen, "the read after the replay was dropped by the full log");
  ArchState second = b.validated;
  log.check(second.step == waiting, "checkpoint after the replay at step %lu, expected %lu",
            second.step, waiting);

  // a second rollback to that checkpoint replays the read and recovers
  b.run(30);
  clear_observations(b);
  b.raise_alarm();
  uint64_t second_horizon = b.horizon_at_alarm;
  for (int i = 0; i < 2000 && !b.recovered && !b.escalated; i++) b.tick();
  b.run(20);
  log.check(b.validated.step >= second.step, "validated step %lu", b.validated.step);
  check_rollback(log, b, second, second_horizon);
  log.check(!b.lost_seen, "replay entry lost");
  std::printf("  full replay log: read at step %lu kept, second rollback from step %lu\n", waiting,
              second.step);
  b.run(600);
  log.check(b.escalated == 0, "escalation after the rollback");
  log.end();
}

void test_split(TestLog& log, uint32_t seed) {
  log.begin("recovery_split_idle");
  Bench b(&log, seed);
  b.split = true;
  b.reset();
  b.run(600);
  int done = b.ckpt_done;
  b.gate_req = true;
  b.apply();
  b.dut->clk = 0;
  b.dut->eval();
  log.check(b.dut->gate_ckpt_done, "split gate request not answered at once");
  b.tick();
  b.gate_req = false;
  b.run(5);
  log.check(b.ckpt_done == done + 1, "split gate answers %d", b.ckpt_done - done);
  b.raise_alarm();
  b.run(100);
  log.check(b.ckpt_reqs == 0 && b.validations == 0 && b.halt_cycles == 0 && b.flushes == 0 &&
                b.restore_index.empty() && b.unwound.empty(),
            "split activity: requests %d validations %d halt %d", b.ckpt_reqs, b.validations,
            b.halt_cycles);
  log.end();
}


// Forward recovery through the whole subsystem in triple-core mode: a main/checker alarm with the
// third core agreeing with one of the two, a store in most cycles whose old data lands one cycle
// after its retirement, as the core's stores do. The restore gives the state after the third
// core's retirement of cycle T-4, the unwind removes exactly the stores retired after that cycle,
// and the recovery point becomes the newest checkpoint. With the main core in the minority, a store
// that retired in cycle C sends the island to rollback instead.
void test_forward(TestLog& log, uint32_t seed, int vote, int store_period, bool store_in_c) {
  log.begin(std::string("recovery_forward_") + (vote == 1 ? "checker" : "main") + "_minority_" +
            std::to_string(store_period) + (store_in_c ? "_store_in_c" : ""));
  Bench b(&log, seed);
  b.triple = true;
  b.vote = vote;
  b.appends = std::deque<UndoEntry>(1);
  b.reset();
  settle_on_checkpoint(b);
  b.interval = 4096;
  b.store_period = store_period;
  b.run(40);
  // the alarm cycle T is the next one, so the cycles C-1 and C are five and four cycles back
  auto stored = [&](uint64_t when) {
    for (uint64_t retired : b.store_retired) {
      if (retired == when) return true;
    }
    return false;
  };
  for (int i = 0; i < 50; i++) {
    bool in_c = stored(b.cycle - 4);
    bool around = stored(b.cycle - 5) || in_c;
    if (store_in_c ? in_c : !around) break;
    b.tick();
  }
  int validations = b.validations;
  clear_observations(b);
  b.raise_alarm();
  for (int i = 0; i < 600 && !b.recovered && !b.forwards && !b.escalated; i++) b.tick();
  b.run(20);

  uint64_t t = b.alarm_cycle;
  uint64_t c = t - 4;
  ArchState point = b.arch_after[c];
  Bench::fill_tap(point);
  if (vote == 2 && store_in_c) {
    log.check(stored(c) && b.forwards == 0 && b.recovered == 1 && b.fallbacks == 1 &&
                  b.taps_at.empty() && b.escalated == 0,
              "store in C %d: forward %d recovered %d fallbacks %d", stored(c), b.forwards,
              b.recovered, b.fallbacks);
    log.end();
    return;
  }
  log.check(b.forwards == 1 && b.recovered == 0 && b.escalated == 0 && b.fallbacks == 0,
            "forward %d recovered %d escalated %d fallbacks %d", b.forwards, b.recovered,
            b.escalated, b.fallbacks);
  log.check(b.minority == (vote == 1 ? 1 : 0), "minority %d", b.minority);
  log.check(b.taps_at.size() == 1 && b.taps_at[0] == t + 3, "donor taps %zu", b.taps_at.size());
  log.check(b.restore_index.size() == size_t(rb::kArchWords) && b.restore_bad == 0,
            "restored %zu words, %d flagged", b.restore_index.size(), b.restore_bad);
  for (size_t i = 0; i < b.restore_index.size() && i < size_t(rb::kArchWords); i++) {
    int index = b.restore_index[i];
    uint64_t want = index == 0 ? point.tap[0]
                    : index < kGprs ? point.gpr[index]
                                    : point.tap[index - kGprs + 1];
    log.check(index == int(i) && b.restore_data[i] == want,
              "restore word %zu index %d data %016lx expected %016lx", i, index, b.restore_data[i],
              want);
  }

  // stores retired after cycle C are unwound, newest first, and no other
  size_t kept = 0;
  for (uint64_t retired : b.store_retired) kept += retired <= c;
  size_t expect = b.undo_at_flush - kept;
  log.check(b.unwound.size() == expect && expect > 0, "unwound %zu entries expected %zu",
            b.unwound.size(), expect);
  for (size_t i = 0; i < b.unwound.size() && i < expect; i++) {
    const UndoEntry& want = b.undo[b.undo_at_flush - 1 - i];
    log.check(b.unwound[i].addr == want.addr && b.unwound[i].data == want.data,
              "unwind write %zu addr %x expected %x", i, b.unwound[i].addr, want.addr);
  }

  // the point is the newest checkpoint, not counted in CKPT_COUNT, and nothing is replayed
  uint64_t target = b.dut->rootp->cw_recovery__DOT__target_step;
  log.check(target == point.step && b.validations == validations,
            "target step %lu expected %lu, validations %d", target, point.step,
            b.validations - validations);
  log.check(b.replay_cycles == 0, "replay active %d cycles", b.replay_cycles);
  log.check(b.first_retire > t && b.recovery_time == uint32_t(b.first_retire - t),
            "recovery time %u, F - T is %lu", b.recovery_time, b.first_retire - t);
  std::printf("  forward recovery with a store every %d steps: %u cycles, %zu entries unwound\n",
              store_period, b.recovery_time, b.unwound.size());
  log.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_from_args(argc, argv, 1);
  TestLog log;
  test_entries(log, seed, 0);
  test_entries(log, seed, 1);
  test_entries(log, seed, 256);
  test_past_horizon(log, seed, true);
  test_past_horizon(log, seed, false);
  test_outside_wait(log, seed, false, false, 150, 150);
  test_outside_wait(log, seed, true, false, 20, 0);
  test_outside_wait(log, seed, true, true, 150, 150);
  test_record_arm(log, seed);
  test_undo_uncorrectable(log, seed);
  test_limit_in_unwind(log, seed);
  test_limit_at_replay_start(log, seed);
  test_replay_full_hold(log, seed);
  test_split(log, seed);
  test_forward(log, seed, 1, 1, false);
  test_forward(log, seed, 1, 3, true);
  test_forward(log, seed, 2, 4, false);
  test_forward(log, seed, 2, 4, true);
  return log.finish("tb_recovery");
}
