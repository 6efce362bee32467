#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcw_rb_ctl.h"
#include "bus_tb.h"
#include "rb_model.h"
#include "tcm_model.h"
#include "verilated.h"

namespace {

const int kIdxBits = 6;
const int kMcycleWord = 52;
const int kThirdUncorrWord = 10;

// checkpoint engine, undo log, replay log, gate and main core stand-ins
struct Setup {
  bool active = true;
  int idle_delay = 3;
  bool parked = false;
  int undo_entries = 0;
  uint64_t target_step = 100;
  uint32_t target_serial = 0x17;
  uint32_t target_undo = 0x40;
  uint32_t target_replay = 0x05;
  uint64_t verified_steps = 120;
  bool record_ours = false;
  int replay_wait = 0;
  int commit_after = -1;
  int new_access_wait = 0;
  int wfi_wait = 0;
  bool wait_in_halt = false;
  int refill = 6;
  bool never_retire = false;
  int replay_end_after = 20;
  int flip_word = -1;
  int flip_bits = 1;

  // triple-core mode: the vote presented two cycles after a main/checker alarm, the DTCM test,
  // the recovery point from the checkpoint engine, unwind lengths in order, and signature faults
  bool triple = false;
  bool vote_main = false;
  bool vote_check = false;
  bool vote_split = false;
  bool suspect = false;
  uint64_t fwd_step = 131;
  uint32_t fwd_undo = 0x4C;
  uint32_t fwd_replay = 0x09;
  bool point_reused = false;
  std::vector<int> unwind_lengths;
  uint64_t sig_fault[3] = {0, 0, 0};
  uint64_t point_fault = 0;
  bool third_uncorr = false;
};

struct Trace {
  int flushes = 0;
  uint64_t flush_cycle = 0;
  bool idle_before_flush = false;
  int unwind_starts = 0;
  uint32_t unwind_to = 0;
  uint64_t unwind_start_cycle = 0;
  uint64_t unwind_done_cycle = 0;
  std::vector<int> restore_order;
  std::vector<uint64_t> restore_cycles;
  int restore_bad_code = 0;
  int restore_dones = 0;
  uint64_t restore_done_cycle = 0;
  int replay_starts = 0;
  uint64_t replay_start_cycle = 0;
  uint32_t replay_from = 0;
  uint64_t replay_step = 0;
  uint64_t replay_horizon = 0;
  int horizon_reqs = 0;
  int arms = 0;
  uint32_t arm_tag = 0;
  uint64_t arm_cycle = 0;
  uint64_t resume_cycle = 0;
  bool resumed = false;
  bool mask_gap = false;
  uint64_t retire_cycle = 0;
  int recovered = 0;
  int recovery_valid = 0;
  uint32_t recovery_cycles = 0;
  int escalated = 0;
  int window = 0;
  int limit = 0;
  int uncorr = 0;
  int mismatch = 0;
  int corr = 0;
  int interrupted = 0;
  bool rollback_seen = false;
  bool rollback_after_f = false;
  int halt_in_split = 0;
  int wait_cycles = 0;
  int excluded = 0;
  uint64_t stop_cycle = 0;
  uint64_t escalation_cycle = 0;
  uint64_t model_stop_cycle = 0;
  int after_stop = 0;
  int stop_dropped = 0;
  bool replay_seen = false;

  // triple-core mode
  std::vector<uint64_t> freeze_third;
  std::vector<uint64_t> freeze_check;
  int donor_sel_wrong = 0;
  std::vector<uint64_t> taps;
  uint64_t mask_from = 0;
  uint64_t third_mask_from = 0;
  uint64_t third_mask_until = 0;
  std::vector<uint64_t> extend;
  int marks = 0;
  uint64_t mark_cycle = 0;
  bool mark_third = false;
  std::vector<uint64_t> validates;
  std::vector<uint64_t> drops;
  std::vector<uint64_t> unwind_cycles;
  std::vector<uint32_t> unwind_targets;
  std::vector<uint64_t> forward_status;
  std::vector<uint64_t> rollback_status;
  int forwards = 0;
  uint64_t forward_cycle = 0;
  int forward_events = 0;
  int minority = -1;
  int fallbacks = 0;
  uint64_t fallback_cycle = 0;
  int fallback_code = 0;
  std::vector<uint64_t> alarm_third;
};

tcm::Secded secded;

// record words of the gate's check flags
const uint8_t kRecReq = 1u << 0;
const uint8_t kRecWdata = 1u << 1;
const uint8_t kRecRdata = 1u << 2;
const uint8_t kRecRsp = 1u << 3;

uint64_t word_data(int index) { return 0x0101010101010101ull * uint64_t(index + 1) ^ 0x5A00ull; }

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcw_rb_ctl> dut;
  TestLog* log;
  rb::Model model;
  Setup setup;
  Trace trace;
  uint64_t cycle = 0;
  std::mt19937 rng;
  std::mt19937 sig_rng;
  std::mt19937 ref_rng;
  bool raw_third = false;
  uint64_t third_uncorr_cycle = 0;

  // inputs of the current cycle
  bool rst_n = true;
  bool por_rst_n = true;
  bool quiesce = false;
  bool want_alarm = false;
  bool safe_state = false;
  bool vfy = false;
  uint64_t vfy_step = 0;
  bool valid = false;
  uint64_t valid_step = 0;
  bool inject_undo_corr = false;
  bool inject_undo_uncorr = false;
  bool inject_replay_corr = false;
  bool inject_replay_uncorr = false;
  bool inject_replay_mismatch = false;
  bool inject_gate_mismatch = false;
  uint8_t inject_rec_single = 0;
  uint8_t inject_rec_double = 0;
  bool inject_restore_uncorr_main = false;
  bool inject_restore_uncorr_check = false;
  bool extra_retire = false;
  bool want_third = false;
  bool expect_forward = false;

  // triple-core stand-ins: third-core compare masked after a masked cycle, the cycle in which each
  // core took its last restore word, and the cycles of the decision after the alarm
  bool prev_third_mask = true;
  uint64_t last_word[3] = {0, 0, 0};
  bool last_seen[3] = {false, false, false};
  uint64_t seq_start = 0;
  bool seq_third = false;
  bool seq_on = false;

  // stand-in state
  bool prev_mask = false;
  bool prev_halt = false;
  int halted_for = 0;
  bool core_idle = false;
  int unwind_left = -1;
  uint32_t undo_pos = 0;
  bool unwind_done_next = false;
  uint32_t rst_index_q = 0;
  bool armed = false;
  bool answering = false;
  bool answer_double = false;
  int commit_left = -1;
  int wait_left = 0;
  int new_access_left = 0;
  int wfi_left = 0;
  bool replay_on = false;
  int refill_count = 0;
  bool retire_now = false;
  int replay_end_left = -1;

  Bench(TestLog* test_log, uint32_t seed) : log(test_log), rng(seed), sig_rng(seed + 7), ref_rng(seed + 11) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->fatalOnError(false);
    dut.reset(new Vcw_rb_ctl(context.get()));
    dut->clk = 0;
    dut->rst_n = 1;
    dut->por_rst_n = 1;
    dut->eval();
  }

  ~Bench() { dut->final(); }

  void set_code(int index) {
    uint64_t data = word_data(index);
    uint8_t check = secded.check(data, uint32_t(index));
    if (index == setup.flip_word) {
      data ^= 1ull << 7;
      if (setup.flip_bits > 1) data ^= 1ull << 40;
    }
    dut->rst_code[0] = uint32_t(data);
    dut->rst_code[1] = uint32_t(data >> 32);
    dut->rst_code[2] = check;
  }

  bool code_ok(int index) const {
    uint64_t data = uint64_t(dut->rst_code[0]) | (uint64_t(dut->rst_code[1]) << 32);
    uint8_t check = uint8_t(dut->rst_code[2] & 0xFF);
    uint64_t want = word_data(index);
    if (index == setup.flip_word) {
      want ^= 1ull << 7;
      if (setup.flip_bits > 1) want ^= 1ull << 40;
    }
    return data == want && check == secded.check(word_data(index), uint32_t(index));
  }

  // signature of core k in cycle c: the fold of its state of cycle c-1, where mcycle counts from the
  // second cycle after its last restore word
  uint64_t core_sig(int k, uint64_t c) {
    if (!last_seen[k] || c < last_word[k] + 2) return sig_rng() ^ (uint64_t(sig_rng()) << 32);
    uint64_t fold = 0;
    for (int i = 0; i < rb::kArchWords; i++) {
      uint64_t word = word_data(i);
      if (i == kMcycleWord) word += c - 2 - last_word[k];
      fold ^= i == 0 ? word : (word << i) | (word >> (64 - i));
    }
    return fold ^ setup.sig_fault[k];
  }

  // the partner's signature one program cycle after the recovery cycle folds the recovery point as
  // the donor holds it, mcycle included; a copy fault makes the restored words differ from it
  uint64_t point_sig() {
    uint64_t fold = 0;
    for (int i = 0; i < rb::kArchWords; i++) {
      uint64_t word = word_data(i);
      fold ^= i == 0 ? word : (word << i) | (word >> (64 - i));
    }
    return fold ^ setup.point_fault;
  }

  uint64_t ref_noise() { return ref_rng() ^ (uint64_t(ref_rng()) << 32); }

  // the vote of the alarm's divergent cycle is presented only two cycles after the alarm
  void apply_triple() {
    bool vote_cycle = seq_on && !seq_third && cycle == seq_start + 2;
    dut->cfg_triple = setup.triple;
    dut->third_alarm = want_third && (raw_third || !prev_third_mask);
    dut->vote_main = vote_cycle ? setup.vote_main : !setup.vote_main;
    dut->vote_check = vote_cycle ? setup.vote_check : !setup.vote_check;
    dut->vote_split = vote_cycle ? setup.vote_split : !setup.vote_split;
    dut->fwd_suspect = setup.suspect;
    dut->fwd_step = setup.point_reused ? setup.target_step : setup.fwd_step;
    dut->fwd_target_undo = setup.fwd_undo;
    dut->main_sig_value = core_sig(0, cycle);
    dut->check_sig_value = core_sig(1, cycle);
    dut->third_sig_value = core_sig(2, cycle);

    // compare copies of the signatures, which hold the partner's in T+1 only
    bool ref_cycle = seq_on && cycle == seq_start + 1;
    bool partner_check = !seq_third && setup.vote_check && !setup.vote_main;
    dut->main_sig_d2 = ref_cycle && seq_third ? point_sig() : ref_noise();
    dut->main_sig_d4 = ref_cycle && !seq_third && !partner_check ? point_sig() : ref_noise();
    dut->check_sig_d2 = ref_cycle && partner_check ? point_sig() : ref_noise();
    dut->restore_uncorr_third = setup.third_uncorr && cycle == third_uncorr_cycle;
  }

  void apply() {
    bool alarm = want_alarm && !prev_mask;
    dut->rst_n = rst_n;
    dut->por_rst_n = por_rst_n;
    dut->func_quiesce = quiesce;
    dut->cfg_active = setup.active;
    dut->safe_state = safe_state;
    dut->alarm = alarm;
    dut->main_stat_idle = core_idle;
    dut->main_ret_valid = retire_now || extra_retire;
    dut->vfy_valid = vfy;
    dut->vfy_step = vfy_step;
    dut->target_step = setup.target_step;
    dut->target_undo = setup.target_undo;
    dut->valid_pulse = valid;
    dut->valid_step = valid_step;
    dut->unwind_done = unwind_done_next;
    dut->undo_err_corr = inject_undo_corr;
    dut->undo_err_uncorr = inject_undo_uncorr;
    set_code(int(rst_index_q));
    dut->restore_uncorr_main = inject_restore_uncorr_main;
    dut->restore_uncorr_check = inject_restore_uncorr_check;
    dut->replay_end = replay_end_left == 0;
    dut->replay_mismatch = inject_replay_mismatch;
    dut->replay_err_corr = inject_replay_corr;
    dut->replay_err_uncorr = inject_replay_uncorr;
    dut->gate_replay_armed = armed;
    dut->replay_active = replay_on;
    dut->gate_replay_mismatch = inject_gate_mismatch || answer_double;
    dut->gate_rec_single = inject_rec_single;
    dut->gate_rec_double = inject_rec_double;
    dut->core_parked = setup.parked;
    apply_triple();

    // the waits follow the halt of this very cycle
    dut->clk = 0;
    dut->eval();
    bool halt = dut->rb_halt;
    bool running =
        trace.resumed && !halt && refill_count >= setup.refill && trace.retire_cycle == 0;
    bool halt_wait = setup.wait_in_halt && halt && model.phase == rb::Phase::kRollback;
    bool record = armed || answering;
    dut->gate_rsp_wait = halt_wait || (running && ((record && wait_left > 0) ||
                                                   (!record && new_access_left > 0)));
    dut->main_stat_wfi = halt_wait || (running && !record && new_access_left == 0 && wfi_left > 0);
  }

  void observe() {
    bool alarm = dut->alarm;
    bool halt = dut->rb_halt;
    if (dut->rb_start) {
      log->check(alarm || (setup.triple && dut->third_alarm), "cycle %lu rb_start without alarm",
                 cycle);
    }
    if (!setup.active && (halt || dut->cmp_mask || dut->rb_start)) trace.halt_in_split++;
    if (dut->rb_flush) {
      trace.flushes++;
      trace.flush_cycle = cycle;
      trace.idle_before_flush = core_idle || setup.parked;
      log->check(halt, "cycle %lu flush while not halted", cycle);
    }
    if (dut->unwind_start) {
      trace.unwind_starts++;
      trace.unwind_to = dut->unwind_to;
      trace.unwind_start_cycle = cycle;
    }
    if (dut->restore_valid) {
      trace.restore_order.push_back(dut->restore_index);
      trace.restore_cycles.push_back(cycle);
      if (!code_ok(dut->restore_index)) trace.restore_bad_code++;
      log->check(halt && dut->cmp_mask, "cycle %lu restore word while running or unmasked", cycle);
    }
    if (dut->restore_done) {
      trace.restore_dones++;
      trace.restore_done_cycle = cycle;
    }
    if (dut->replay_start) {
      trace.replay_starts++;
      trace.replay_start_cycle = cycle;
      // the parent wires the checkpoint engine's target to the replay log and the gate
      trace.replay_from = setup.target_replay;
      trace.replay_step = setup.target_step;
      trace.replay_horizon = dut->replay_horizon;
    }
    if (dut->horizon_req) trace.horizon_reqs++;
    if (dut->gate_replay_arm) {
      trace.arms++;
      trace.arm_tag = setup.target_serial;
      trace.arm_cycle = cycle;
    }
    if (model.phase == rb::Phase::kRollback && !trace.resumed && !dut->cmp_mask &&
        cycle > model.alarm_cycle && halt) {
      trace.mask_gap = true;
    }
    if (prev_halt && !halt && model.phase == rb::Phase::kRollback) {
      trace.resumed = true;
      trace.resume_cycle = cycle;
    }
    if (dut->stat_rollback) {
      trace.rollback_seen = true;
      if (trace.recovered) trace.rollback_after_f = true;
    }
    if (dut->flt_recovered) trace.recovered++;
    if (dut->stat_recovery_valid) {
      trace.recovery_valid++;
      trace.recovery_cycles = dut->stat_recovery_cycles;
    }
    if (dut->flt_escalated) trace.escalated++;
    if (dut->flt_rb_window) trace.window++;
    if (dut->flt_rb_limit) trace.limit++;
    if (dut->flt_log_uncorr) trace.uncorr++;
    if (dut->flt_rb_mismatch) trace.mismatch++;
    if (dut->flt_log_corr) trace.corr++;
    if (dut->flt_rb_interrupted) trace.interrupted++;
    if (dut->flt_escalated) {
      log->check(dut->flt_rb_window || dut->flt_rb_limit || dut->flt_log_uncorr ||
                     dut->flt_rb_mismatch,
                 "cycle %lu escalation without a source", cycle);
      if (trace.escalation_cycle == 0) trace.escalation_cycle = cycle - 1;
    }

    // the stop holds until reset, and no step of the sequence follows the stop cycle
    if (rst_n && trace.stop_cycle != 0 && !dut->rb_stop) trace.stop_dropped++;
    if (dut->rb_stop && trace.stop_cycle == 0) trace.stop_cycle = cycle;
    bool step = dut->unwind_start || dut->restore_valid || dut->restore_done || dut->replay_start ||
                dut->gate_replay_arm || dut->horizon_req;
    if (trace.stop_cycle != 0 && (cycle > trace.stop_cycle ? step : bool(dut->gate_replay_arm))) {
      trace.after_stop++;
    }
    if (replay_on) trace.replay_seen = true;
    observe_triple();
  }

  void observe_triple() {
    if (dut->rb_start) {
      seq_on = true;
      seq_start = cycle;
      seq_third = dut->third_alarm && !dut->alarm;
    }
    if (dut->rb_freeze_third) trace.freeze_third.push_back(cycle);
    if (dut->rb_freeze_check) trace.freeze_check.push_back(cycle);
    // the donor select follows the freeze from T+1
    if ((dut->rb_freeze_third || dut->rb_freeze_check) && !dut->rb_start &&
        dut->rb_donor_sel != dut->rb_freeze_check) {
      trace.donor_sel_wrong++;
    }
    if (dut->rb_tap_donor) trace.taps.push_back(cycle);
    if (seq_on && dut->cmp_mask && trace.mask_from == 0) trace.mask_from = cycle;
    if (seq_on && dut->cmp_third_mask && trace.third_mask_from == 0) trace.third_mask_from = cycle;
    if (seq_on && trace.third_mask_from != 0 && dut->cmp_third_mask) trace.third_mask_until = cycle;
    if (dut->stream_extend) trace.extend.push_back(cycle);
    if (dut->fwd_mark) {
      trace.marks++;
      trace.mark_cycle = cycle;
      trace.mark_third = dut->fwd_third;
    }
    if (dut->fwd_validate) trace.validates.push_back(cycle);
    if (dut->fwd_drop) trace.drops.push_back(cycle);
    if (dut->unwind_start) {
      trace.unwind_cycles.push_back(cycle);
      trace.unwind_targets.push_back(dut->unwind_to);
    }
    if (dut->stat_forward) trace.forward_status.push_back(cycle);
    if (dut->stat_rollback) trace.rollback_status.push_back(cycle);
    if (dut->flt_forward) {
      trace.forwards++;
      trace.forward_cycle = cycle;
    }
    if (dut->stat_forward_event) {
      trace.forward_events++;
      trace.minority = dut->stat_forward_minority;
    }
    if (dut->stat_fallback_event) {
      trace.fallbacks++;
      trace.fallback_cycle = cycle;
      trace.fallback_code = dut->stat_fallback_event ? dut->stat_forward_fallback : 0;
    }
    if (dut->flt_alarm_third) trace.alarm_third.push_back(cycle);
    if (dut->restore_valid && dut->restore_index == kThirdUncorrWord && third_uncorr_cycle == 0) {
      third_uncorr_cycle = cycle + 4;
    }
    if (dut->restore_valid && dut->restore_index == rb::kArchWords - 1) {
      for (int k = 0; k < 3; k++) {
        last_word[k] = cycle + 2 * k;
        last_seen[k] = true;
      }
    }
  }

  // the alarms the rollback model counts: both kinds, except those of the forward decision
  bool model_alarm() {
    bool main_alarm = dut->alarm;
    bool third = setup.triple && dut->third_alarm;
    bool deciding = seq_on && cycle > seq_start && cycle <= seq_start + 2;
    if (deciding && seq_third) main_alarm = false;
    if (deciding) third = false;
    return main_alarm || third;
  }

  // model expectations for the reports of the previous cycle
  void check_reports() {
    bool rolled = model.recovered && !expect_forward;
    bool forward = model.recovered && expect_forward;
    log->check(dut->flt_recovered == rolled, "cycle %lu recovered %d expected %d", cycle,
               dut->flt_recovered, rolled);
    log->check(dut->flt_forward == forward, "cycle %lu forward %d expected %d", cycle,
               dut->flt_forward, forward);
    log->check(dut->stat_recovery_valid == model.recovered, "cycle %lu recovery valid %d expected %d",
               cycle, dut->stat_recovery_valid, model.recovered);
    if (model.recovered) {
      log->check(dut->stat_recovery_cycles == uint32_t(model.recovery_time),
                 "cycle %lu recovery time %u expected %d", cycle, dut->stat_recovery_cycles,
                 model.recovery_time);
    }
    log->check(dut->flt_rb_window == model.window, "cycle %lu rb_window %d expected %d", cycle,
               dut->flt_rb_window, model.window);
    log->check(dut->flt_rb_limit == model.limit, "cycle %lu rb_limit %d expected %d", cycle,
               dut->flt_rb_limit, model.limit);
  }

  void environment_after() {
    bool halt = dut->rb_halt;

    // main core: idle some cycles into the halt, then after the resume a refill, the wait of an
    // armed device access for its response, and the first retirement. The gate drops the armed
    // flag when it matches the access, and flags a mismatch for an uncorrectable record a cycle
    // after it finds one while it answers.
    answer_double = answering && inject_rec_double != 0;
    halted_for = halt ? halted_for + 1 : 0;
    if (halt) refill_count = 0;
    core_idle = halt && halted_for > setup.idle_delay;
    retire_now = false;
    if (trace.resumed && !halt && trace.retire_cycle == 0 && !setup.never_retire) {
      if (refill_count < setup.refill) {
        refill_count++;
      } else if (armed || answering) {
        if (commit_left == 0) {
          armed = false;
          answering = true;
        }
        if (commit_left >= 0) commit_left--;
        if (wait_left > 0) {
          wait_left--;
        } else {
          armed = false;
          answering = false;
        }
      } else if (new_access_left > 0) {
        new_access_left--;
      } else if (wfi_left > 0) {
        wfi_left--;
      } else {
        retire_now = true;
        trace.retire_cycle = cycle + 1;
      }
    }

    // undo log: entries newest first, one a cycle
    unwind_done_next = false;
    if (dut->unwind_start) {
      unwind_left = setup.undo_entries;
      if (!setup.unwind_lengths.empty()) {
        unwind_left = setup.unwind_lengths.front();
        setup.unwind_lengths.erase(setup.unwind_lengths.begin());
      }
      undo_pos = dut->unwind_to + uint32_t(unwind_left);
    }

    // checkpoint engine: the recovery point becomes the target when it is validated
    if (dut->fwd_validate && !setup.point_reused) {
      setup.target_step = setup.fwd_step;
      setup.target_serial = (setup.target_serial + 1) & 0xFF;
      setup.target_undo = setup.fwd_undo;
      setup.target_replay = setup.fwd_replay;
    }
    if (unwind_left == 0) {
      unwind_done_next = true;
      unwind_left = -1;
      trace.unwind_done_cycle = cycle + 1;
    } else if (unwind_left > 0) {
      undo_pos--;
      unwind_left--;
    }

    // checkpoint engine restore port, one cycle behind the index
    rst_index_q = dut->rst_index;

    // gate record
    if (dut->gate_replay_arm) {
      armed = setup.record_ours;
      commit_left = armed ? setup.commit_after : -1;
      wait_left = setup.replay_wait;
      new_access_left = setup.new_access_wait;
      wfi_left = setup.wfi_wait;
    }

    // replay log, which ignores a start in a stop cycle
    if (dut->replay_start && !dut->rb_stop && setup.target_step < dut->replay_horizon) {
      replay_end_left = setup.replay_end_after;
      replay_on = true;
    }
    if (dut->replay_end) replay_on = false;
    if (replay_end_left >= 0 && trace.resumed) replay_end_left--;
    if (replay_end_left < -1) replay_end_left = -1;

    prev_mask = dut->cmp_mask;
    prev_third_mask = dut->cmp_third_mask;
    prev_halt = halt;
    if (seq_on && !halt && trace.resumed) seq_on = false;
  }

  void tick() {
    apply();
    dut->clk = 0;
    dut->eval();
    if (rst_n) check_reports();
    observe();
    rb::Wait wait;
    wait.halted = dut->rb_halt;
    wait.rsp = dut->gate_rsp_wait;
    wait.wfi = dut->main_stat_wfi;
    wait.replay = dut->replay_active;
    if (wait.rsp || wait.wfi) trace.wait_cycles++;
    if (rb::outside_event(wait) && model.phase == rb::Phase::kRollback) trace.excluded++;
    if (rst_n) {
      model.step(cycle, setup.active, vfy, vfy_step, model_alarm(), wait, dut->main_ret_valid,
                 dut->gate_replay_armed, valid, valid_step);
      if ((model.window || model.limit) && trace.model_stop_cycle == 0) trace.model_stop_cycle = cycle;
    } else {
      model.reset();
    }
    if (quiesce) {
      bool want = model.quiesce();
      log->check(dut->flt_rb_interrupted == want, "cycle %lu interrupted %d expected %d", cycle,
                 dut->flt_rb_interrupted, want);
    } else {
      log->check(!dut->flt_rb_interrupted, "cycle %lu interrupted without quiesce", cycle);
    }
    environment_after();
    dut->clk = 1;
    dut->eval();
    sva_check(context.get(), log, cycle);
    context->timeInc(1);
    cycle++;
    if (!rst_n || !por_rst_n) reset_stand_ins();
  }

  void reset_stand_ins() {
    trace.stop_cycle = 0;
    prev_mask = false;
    prev_third_mask = true;
    seq_on = false;
    for (int k = 0; k < 3; k++) last_seen[k] = false;
    prev_halt = false;
    halted_for = 0;
    core_idle = false;
    unwind_left = -1;
    unwind_done_next = false;
    armed = false;
    answering = false;
    answer_double = false;
    commit_left = -1;
    wait_left = 0;
    new_access_left = 0;
    wfi_left = 0;
    replay_on = false;
    refill_count = 0;
    retire_now = false;
    replay_end_left = -1;
    if (!por_rst_n) model.por_reset();
  }

  void reset() {
    rst_n = false;
    por_rst_n = false;
    for (int i = 0; i < 3; i++) tick();
    rst_n = true;
    por_rst_n = true;
    tick();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  // verified events up to the given step count, one every other cycle
  void verify_until(uint64_t last_step) {
    for (uint64_t s = last_step > 20 ? last_step - 20 : 0; s <= last_step; s++) {
      vfy = true;
      vfy_step = s;
      tick();
      vfy = false;
      tick();
    }
  }

  void alarm() {
    want_alarm = true;
    tick();
    want_alarm = false;
  }

  // runs until the rollback completes, escalates or gives up
  void run_rollback(int limit = 2000) {
    for (int i = 0; i < limit; i++) {
      tick();
      if (trace.recovered || trace.forwards || trace.escalated) break;
    }
    run(3);
  }
};

// checks of one completed rollback against the sequence table
void check_sequence(TestLog& log, Bench& b) {
  const Setup& s = b.setup;
  const Trace& t = b.trace;
  log.check(t.flushes == 1, "flush pulses %d", t.flushes);
  log.check(t.idle_before_flush, "flush before the core reported idle");
  log.check(t.unwind_starts == 1 && t.unwind_to == s.target_undo, "unwind starts %d to %x",
            t.unwind_starts, t.unwind_to);
  log.check(t.unwind_start_cycle > t.flush_cycle, "unwind before the flush");
  log.check(int(t.restore_order.size()) == rb::kArchWords, "restored %zu words",
            t.restore_order.size());
  std::vector<int> seen(rb::kArchWords, 0);
  for (int index : t.restore_order) {
    if (index < rb::kArchWords) seen[index]++;
  }
  for (int i = 0; i < rb::kArchWords; i++) log.check(seen[i] == 1, "word %d restored %d times", i, seen[i]);
  for (size_t i = 1; i < t.restore_cycles.size(); i++) {
    log.check(t.restore_cycles[i] == t.restore_cycles[i - 1] + 1, "restore not one word a cycle");
  }
  if (!t.restore_cycles.empty()) {
    log.check(t.restore_cycles.front() > t.flush_cycle, "restore before the flush");
    log.check(t.restore_done_cycle > t.restore_cycles.back(), "shadow reset before the last word");
  }
  log.check(t.restore_bad_code == 0, "%d restore words with a wrong code", t.restore_bad_code);
  log.check(t.restore_dones == 1 && t.restore_done_cycle >= t.unwind_done_cycle,
            "restore done %d at %lu, unwind done at %lu", t.restore_dones, t.restore_done_cycle,
            t.unwind_done_cycle);
  log.check(t.replay_starts == 1 && t.replay_start_cycle > t.restore_done_cycle - 1,
            "replay starts %d", t.replay_starts);
  log.check(t.replay_from == s.target_replay && t.replay_step == s.target_step &&
                t.replay_horizon == b.model.horizon,
            "replay from %x step %lu horizon %lu expected %x %lu %lu", t.replay_from, t.replay_step,
            t.replay_horizon, s.target_replay, s.target_step, b.model.horizon);
  log.check(t.arms == 1 && t.arm_tag == s.target_serial && t.arm_cycle < t.resume_cycle,
            "record armed %d times with tag %x", t.arms, t.arm_tag);
  log.check(t.resumed && t.resume_cycle > t.replay_start_cycle, "no resume after the replay start");
  log.check(!t.mask_gap, "comparators unmasked before the resume");
  log.check(t.recovered == 1 && t.recovery_valid == 1, "recovered %d, recovery valid %d",
            t.recovered, t.recovery_valid);
  log.check(t.escalated == 0 && t.uncorr == 0 && t.mismatch == 0, "escalation %d", t.escalated);
  log.check(t.rollback_seen && !t.rollback_after_f, "STATUS.ROLLBACK seen %d after F %d",
            t.rollback_seen, t.rollback_after_f);
}

// an escalation stops the sequence in its own cycle, for good
void check_stop(TestLog& log, Bench& b) {
  const Trace& t = b.trace;
  log.check(t.stop_cycle != 0 && t.stop_cycle == t.escalation_cycle, "stop at %lu, escalation at %lu",
            t.stop_cycle, t.escalation_cycle);
  log.check(t.after_stop == 0 && t.stop_dropped == 0, "%d steps after the stop, stop dropped %d times",
            t.after_stop, t.stop_dropped);
}

void test_rollback(TestLog& log, uint32_t seed, int entries) {
  log.begin("rollback_undo_" + std::to_string(entries));
  Bench b(&log, seed);
  b.setup.undo_entries = entries;
  b.setup.replay_end_after = 2;
  b.reset();
  b.verify_until(b.setup.verified_steps);
  b.run(5);
  b.alarm();
  b.run_rollback();
  check_sequence(log, b);
  log.check(b.trace.horizon_reqs == 1, "past-horizon requests %d", b.trace.horizon_reqs);
  log.check(b.trace.recovery_cycles <= uint32_t(rb::kLimit), "recovery time %u over the limit",
            b.trace.recovery_cycles);
  // the unwind dominates once the log holds more than the restore
  if (entries == 256) {
    log.check(b.trace.recovery_cycles > 256, "full log recovered in %u cycles",
              b.trace.recovery_cycles);
  }
  std::printf("  undo entries %d: recovery time %u cycles\n", entries, b.trace.recovery_cycles);

  // the window stays open until a checkpoint at or beyond the horizon is validated
  b.run(10);
  b.valid = true;
  b.valid_step = b.model.horizon - 1;
  b.tick();
  b.valid = false;
  log.check(b.model.phase == rb::Phase::kWindow, "window closed by an older checkpoint");
  b.run(3);
  b.valid = true;
  b.valid_step = b.model.horizon;
  b.tick();
  b.valid = false;
  b.run(3);

  // a later alarm is a new rollback
  b.trace = Trace();
  b.refill_count = 0;
  b.alarm();
  b.run_rollback();
  log.check(b.trace.recovered == 1 && b.trace.escalated == 0, "second rollback after the window");
  log.end();
}

void test_past_horizon(TestLog& log, uint32_t seed) {
  log.begin("past_horizon");
  Bench b(&log, seed);
  b.setup.target_step = 121;
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run_rollback();
  check_sequence(log, b);
  log.check(b.model.horizon == 121, "horizon %lu", b.model.horizon);
  log.check(b.trace.horizon_reqs == 1, "past-horizon cause raised %d times", b.trace.horizon_reqs);
  log.end();
}

void test_replay_then_end(TestLog& log, uint32_t seed) {
  log.begin("replay_end_requests_checkpoint");
  Bench b(&log, seed);
  b.setup.target_step = 90;
  b.setup.replay_end_after = 30;
  b.reset();
  b.verify_until(130);
  b.alarm();
  b.run_rollback();
  check_sequence(log, b);
  log.check(b.trace.horizon_reqs == 0, "past-horizon cause at the resume");
  b.run(40);
  log.check(b.trace.horizon_reqs == 1, "replay end raised %d requests", b.trace.horizon_reqs);
  log.end();
}

void test_record_armed(TestLog& log, uint32_t seed) {
  log.begin("record_armed_wait");
  Bench b(&log, seed);
  b.setup.record_ours = true;
  b.setup.replay_wait = 500;
  b.setup.undo_entries = 3;
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run_rollback(3000);
  check_sequence(log, b);
  // the recovery time leaves out the cycles spent waiting for the outstanding response
  uint64_t span = b.trace.retire_cycle - b.model.alarm_cycle;
  log.check(span > 500 && b.trace.recovery_cycles + 500 == span, "span %lu recovery time %u", span,
            b.trace.recovery_cycles);
  log.end();
}

void test_parked_access(TestLog& log, uint32_t seed) {
  log.begin("parked_device_access");
  Bench b(&log, seed);
  b.setup.idle_delay = 100000;
  b.setup.parked = true;
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run_rollback();
  check_sequence(log, b);
  log.end();
}

void test_restore_words(TestLog& log, uint32_t seed) {
  // a single-bit error in a restore word is corrected and reported, every word index
  log.begin("restore_corrected_words");
  for (int word : {0, 1, 31, 32, 33, 57}) {
    Bench b(&log, seed);
    b.setup.flip_word = word;
    b.reset();
    b.verify_until(120);
    b.alarm();
    b.run_rollback();
    check_sequence(log, b);
    log.check(b.trace.corr == 1, "word %d corrected reports %d", word, b.trace.corr);
  }
  log.end();
}

enum class Fault {
  kUndoUncorr, kReplayUncorr, kRecordUncorr, kRestoreMain, kRestoreCheck,
  kReplayMismatch, kGateMismatch, kRetireArmed, kUndoCorr, kReplayCorr, kRecordCorr,
  kRequestCorr, kRequestUncorr, kCommittedCorr, kCommittedUncorr, kArmedDataUncorr,
  kUnarmedDataUncorr, kUnarmedDataCorr, kTwoCorrected, kAnswerCorr, kAnswerUncorr
};

void test_escalation(TestLog& log, uint32_t seed, Fault fault, const char* name) {
  log.begin(std::string("escalation_") + name);
  Bench b(&log, seed);
  b.setup.undo_entries = 20;
  bool committed = fault == Fault::kCommittedCorr || fault == Fault::kCommittedUncorr ||
                   fault == Fault::kTwoCorrected || fault == Fault::kAnswerCorr ||
                   fault == Fault::kAnswerUncorr;
  b.setup.record_ours = fault == Fault::kRecordUncorr || fault == Fault::kRetireArmed ||
                        fault == Fault::kRecordCorr || fault == Fault::kGateMismatch ||
                        fault == Fault::kArmedDataUncorr || committed;
  b.setup.replay_wait = 30;
  if (committed) b.setup.commit_after = 5;
  b.reset();
  b.verify_until(120);
  b.alarm();
  bool injected = false;
  uint64_t first_corr = 0;
  for (int i = 0; i < 1000 && !b.trace.escalated; i++) {
    b.inject_undo_uncorr = b.inject_undo_corr = false;
    b.inject_replay_uncorr = b.inject_replay_corr = b.inject_replay_mismatch = false;
    b.inject_restore_uncorr_main = b.inject_restore_uncorr_check = false;
    b.inject_gate_mismatch = b.extra_retire = false;
    b.inject_rec_single = b.inject_rec_double = 0;
    if (!injected || fault == Fault::kTwoCorrected) {
      bool unwinding = b.trace.unwind_starts == 1 && b.trace.unwind_done_cycle == 0;
      bool restoring = !b.trace.restore_order.empty() && b.trace.restore_dones == 0;
      bool resumed = b.trace.resumed && !b.dut->rb_halt;
      switch (fault) {
        case Fault::kUndoUncorr: injected = b.inject_undo_uncorr = unwinding; break;
        case Fault::kUndoCorr: injected = b.inject_undo_corr = unwinding; break;
        case Fault::kReplayUncorr: injected = b.inject_replay_uncorr = resumed; break;
        case Fault::kReplayCorr: injected = b.inject_replay_corr = resumed; break;
        case Fault::kReplayMismatch: injected = b.inject_replay_mismatch = resumed; break;
        case Fault::kRestoreMain: injected = b.inject_restore_uncorr_main = restoring; break;
        case Fault::kRestoreCheck: injected = b.inject_restore_uncorr_check = restoring; break;
        case Fault::kGateMismatch: injected = b.inject_gate_mismatch = resumed; break;
        case Fault::kRetireArmed: injected = b.extra_retire = resumed && b.armed; break;
        case Fault::kRecordUncorr:
          injected = resumed && b.armed;
          b.inject_rec_double = injected ? kRecRdata : 0;
          break;
        case Fault::kRecordCorr:
          b.inject_rec_single = b.armed ? kRecWdata : 0;
          injected = b.trace.corr > 0;
          break;
        // the gate flags the words read in the arm cycle in the cycle after it, the request word
        // of a record it does not arm included
        case Fault::kRequestCorr:
          injected = b.trace.arms == 1 && b.cycle == b.trace.arm_cycle + 1;
          b.inject_rec_single = injected ? kRecReq : 0;
          break;
        case Fault::kRequestUncorr:
          injected = b.trace.arms == 1 && b.cycle == b.trace.arm_cycle + 1;
          b.inject_rec_double = injected ? kRecReq : 0;
          b.inject_gate_mismatch = injected;
          break;
        // a data word counts at the arm only for a record that the gate arms
        case Fault::kArmedDataUncorr:
        case Fault::kUnarmedDataUncorr:
          injected = b.trace.arms == 1 && b.cycle == b.trace.arm_cycle + 1;
          b.inject_rec_double = injected ? kRecWdata : 0;
          b.inject_gate_mismatch = injected && fault == Fault::kArmedDataUncorr;
          break;
        case Fault::kUnarmedDataCorr:
          injected = b.trace.arms == 1 && b.cycle == b.trace.arm_cycle + 1;
          b.inject_rec_single = injected ? kRecRdata : 0;
          break;
        // the matched access still waits at the gate for the response of its first issue
        case Fault::kCommittedCorr:
          b.inject_rec_single = b.answering ? kRecRsp : 0;
          injected = b.trace.corr > 0;
          break;
        case Fault::kCommittedUncorr:
          injected = resumed && b.answering;
          b.inject_rec_double = injected ? kRecRdata : 0;
          break;
        // the request word goes into error during the wait and the write data word five cycles
        // after its report, while the request word is still in error
        case Fault::kTwoCorrected:
          if (b.answering) b.inject_rec_single = kRecReq;
          if (b.trace.corr > 0 && first_corr == 0) first_corr = b.cycle;
          if (first_corr != 0 && b.cycle >= first_corr + 5) b.inject_rec_single |= kRecWdata;
          injected = b.trace.corr > 1;
          if (!b.answering) b.inject_rec_single = 0;
          break;
        // the flags of the answer cycle arrive in the cycle after it, when the gate no longer
        // shows the wait, and an uncorrectable word there also refuses the access
        case Fault::kAnswerCorr:
        case Fault::kAnswerUncorr:
          injected = resumed && b.answering && b.wait_left == 0;
          if (fault == Fault::kAnswerCorr) {
            b.inject_rec_single = injected ? kRecRdata : 0;
          } else {
            b.inject_rec_double = injected ? kRecRdata : 0;
            b.inject_gate_mismatch = injected;
          }
          break;
      }
    }
    b.tick();
  }
  b.inject_rec_single = 0;
  b.inject_rec_double = 0;
  b.run(5);
  bool corrected = fault == Fault::kUndoCorr || fault == Fault::kReplayCorr ||
                   fault == Fault::kRecordCorr || fault == Fault::kRequestCorr ||
                   fault == Fault::kCommittedCorr || fault == Fault::kTwoCorrected ||
                   fault == Fault::kAnswerCorr;
  bool ignored = fault == Fault::kUnarmedDataUncorr || fault == Fault::kUnarmedDataCorr;
  if (corrected || ignored) {
    int reports = ignored ? 0 : (fault == Fault::kTwoCorrected ? 2 : 1);
    b.run_rollback();
    log.check(injected, "fault never injected");
    log.check(b.trace.corr == reports && b.trace.escalated == 0 && b.trace.recovered == 1,
              "correction reports %d (expected %d) escalations %d recovered %d", b.trace.corr,
              reports, b.trace.escalated, b.trace.recovered);
  } else {
    bool uncorr = fault == Fault::kUndoUncorr || fault == Fault::kReplayUncorr ||
                  fault == Fault::kRecordUncorr || fault == Fault::kRestoreMain ||
                  fault == Fault::kRestoreCheck || fault == Fault::kRequestUncorr ||
                  fault == Fault::kCommittedUncorr || fault == Fault::kArmedDataUncorr ||
                  fault == Fault::kAnswerUncorr;
    log.check(injected, "fault never injected");
    log.check(b.trace.escalated == 1, "escalation reports %d", b.trace.escalated);
    log.check(b.trace.uncorr == (uncorr ? 1 : 0) && b.trace.mismatch == (uncorr ? 0 : 1),
              "log uncorrectable %d mismatch %d", b.trace.uncorr, b.trace.mismatch);
    log.check(b.trace.recovered == 0, "escalated rollback reported as recovered");
    log.check(b.dut->rb_halt && b.dut->cmp_mask, "cores released after the escalation");
    check_stop(log, b);
  }
  log.end();
}

void test_second_alarm(TestLog& log, uint32_t seed, bool during_rollback) {
  log.begin(during_rollback ? "second_alarm_before_f" : "second_alarm_in_window");
  Bench b(&log, seed);
  b.setup.refill = 12;
  b.reset();
  b.verify_until(120);
  b.alarm();
  if (during_rollback) {
    while (!b.trace.resumed && b.cycle < 2000) b.tick();
    b.tick();
    b.alarm();
  } else {
    b.run_rollback();
    b.run(30);
    b.alarm();
  }
  b.run(5);
  log.check(b.trace.window == 1 && b.trace.escalated == 1, "window escalation %d escalated %d",
            b.trace.window, b.trace.escalated);
  log.check(b.trace.recovered == (during_rollback ? 0 : 1), "recovered %d", b.trace.recovered);
  log.check(b.trace.stop_cycle == b.trace.model_stop_cycle, "stop at %lu, model at %lu",
            b.trace.stop_cycle, b.trace.model_stop_cycle);
  check_stop(log, b);
  log.end();
}

void test_limit(TestLog& log, uint32_t seed, bool with_wait) {
  log.begin(with_wait ? "limit_not_counting_wait" : "limit_escalates");
  Bench b(&log, seed);
  b.setup.undo_entries = 256;
  if (with_wait) {
    // the wait is not counted, so a rollback that spans more than 400 cycles still completes
    b.setup.record_ours = true;
    b.setup.replay_wait = 300;
  } else {
    b.setup.never_retire = true;
  }
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run_rollback(3000);
  if (with_wait) {
    log.check(b.trace.recovered == 1 && b.trace.limit == 0, "recovered %d limit %d",
              b.trace.recovered, b.trace.limit);
    log.check(b.trace.retire_cycle - b.model.alarm_cycle > uint64_t(rb::kLimit), "span too short");
  } else {
    log.check(b.trace.limit == 1 && b.trace.escalated == 1 && b.trace.recovered == 0,
              "limit %d escalated %d", b.trace.limit, b.trace.escalated);
    log.check(b.trace.stop_cycle == b.trace.model_stop_cycle, "stop at %lu, model at %lu",
              b.trace.stop_cycle, b.trace.model_stop_cycle);
    check_stop(log, b);
  }
  log.end();
}

// The unwind ends so late that the replay start falls in the escalation cycle of the limit. The
// stand-in unwinds one entry a cycle, so its entry count also stands for cycles held off by the tcm.
void test_limit_at_replay_start(TestLog& log, uint32_t seed) {
  log.begin("limit_at_replay_start");
  const int probe = 100;
  int start_after = 0;
  {
    Bench b(&log, seed);
    b.setup.undo_entries = probe;
    b.reset();
    b.verify_until(120);
    b.alarm();
    b.run_rollback();
    start_after = int(b.trace.replay_start_cycle - b.model.alarm_cycle);
  }
  Bench b(&log, seed);
  const int stop_after = int(rb::limit_cycle(0));
  b.setup.undo_entries = probe + stop_after - start_after;
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run_rollback();
  const Trace& t = b.trace;
  uint64_t stop = b.model.alarm_cycle + uint64_t(stop_after);
  log.check(t.replay_starts == 1 && t.replay_start_cycle == stop && t.model_stop_cycle == stop,
            "replay starts %d at %lu, model limit at %lu, expected %lu", t.replay_starts,
            t.replay_start_cycle, t.model_stop_cycle, stop);
  log.check(t.limit == 1 && t.escalated == 1 && t.recovered == 0, "limit %d escalated %d", t.limit,
            t.escalated);
  log.check(t.arms == 0 && !t.replay_seen && !t.resumed, "arms %d, replay %d, resumed %d", t.arms,
            t.replay_seen, t.resumed);
  check_stop(log, b);
  std::printf("  replay start and limit escalation at T+%d with %d undo entries\n", stop_after,
              b.setup.undo_entries);
  log.end();
}

enum class WaitKind { kNone, kNewAccess, kWfi, kWfiInReplay, kInHalt };

// full undo log with 300 cycles of waiting for an outside event before the first retirement
int run_wait(TestLog& log, uint32_t seed, WaitKind kind, Trace& trace, uint64_t& span) {
  Bench b(&log, seed);
  b.setup.undo_entries = 256;
  b.setup.replay_end_after = 2;
  if (kind == WaitKind::kNewAccess) b.setup.new_access_wait = 300;
  if (kind == WaitKind::kWfi || kind == WaitKind::kWfiInReplay) b.setup.wfi_wait = 300;
  if (kind == WaitKind::kWfiInReplay) {
    b.setup.target_step = 90;
    b.setup.replay_end_after = 1000;
  } else {
    // target at the horizon, so nothing is replayed
    b.setup.target_step = 121;
  }
  b.setup.wait_in_halt = kind == WaitKind::kInHalt;
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run_rollback(3000);
  trace = b.trace;
  span = b.trace.retire_cycle ? b.trace.retire_cycle - b.model.alarm_cycle : 0;
  return int(b.trace.recovery_cycles);
}

void test_outside_wait(TestLog& log, uint32_t seed, WaitKind kind, const char* name) {
  log.begin(std::string("limit_") + name);
  Trace trace;
  uint64_t span = 0;
  int time = run_wait(log, seed, kind, trace, span);
  switch (kind) {
    case WaitKind::kNewAccess:
    case WaitKind::kWfi:
      // the wait is left out, so a rollback that spans more than 400 cycles completes
      log.check(trace.recovered == 1 && trace.limit == 0 && trace.escalated == 0,
                "recovered %d limit %d escalated %d", trace.recovered, trace.limit,
                trace.escalated);
      log.check(span > uint64_t(rb::kLimit) && trace.excluded == 300 &&
                    uint64_t(time) + 300 == span,
                "span %lu recovery time %d excluded %d", span, time, trace.excluded);
      break;
    case WaitKind::kWfiInReplay:
      // a wfi during replay does not wait, so the stand-in's long one counts and escalates
      log.check(trace.wait_cycles > 0 && trace.excluded == 0, "wait %d excluded %d",
                trace.wait_cycles, trace.excluded);
      log.check(trace.limit == 1 && trace.escalated == 1 && trace.recovered == 0,
                "limit %d escalated %d recovered %d", trace.limit, trace.escalated,
                trace.recovered);
      log.check(trace.stop_cycle != 0 && trace.stop_cycle == trace.escalation_cycle &&
                    trace.after_stop == 0 && trace.stop_dropped == 0,
                "stop at %lu, escalation at %lu, %d steps after it", trace.stop_cycle,
                trace.escalation_cycle, trace.after_stop);
      break;
    case WaitKind::kNone:
      break;
    case WaitKind::kInHalt: {
      // waits before the resume count, so the time equals that of the same rollback without them
      Trace plain;
      uint64_t plain_span = 0;
      int plain_time = run_wait(log, seed, WaitKind::kNone, plain, plain_span);
      log.check(trace.wait_cycles > 200 && trace.excluded == 0, "wait %d excluded %d",
                trace.wait_cycles, trace.excluded);
      log.check(trace.recovered == 1 && uint64_t(time) == span && time == plain_time,
                "recovery time %d span %lu, without the halt waits %d", time, span, plain_time);
      break;
    }
  }
  std::printf("  %s: recovery time %d cycles, span %lu\n", name, time, span);
  log.end();
}

void test_reset_during_rollback(TestLog& log, uint32_t seed) {
  log.begin("rst_n_during_rollback");
  Bench b(&log, seed);
  b.setup.undo_entries = 100;
  b.reset();
  b.verify_until(120);
  b.alarm();
  b.run(40);
  // quiesce cycle, then the functional reset alone
  b.quiesce = true;
  b.tick();
  b.quiesce = false;
  log.check(b.trace.interrupted == 1, "interrupted reports %d", b.trace.interrupted);
  b.rst_n = false;
  b.run(4);
  b.rst_n = true;
  b.tick();
  log.check(!b.dut->rb_halt && !b.dut->cmp_mask && !b.dut->stat_rollback,
            "controller not idle after the functional reset");
  // a functional reset outside a rollback reports nothing
  b.run(5);
  b.quiesce = true;
  b.tick();
  b.quiesce = false;
  b.rst_n = false;
  b.run(2);
  b.rst_n = true;
  b.tick();
  log.check(b.trace.interrupted == 1, "interrupted reports %d after a quiet reset",
            b.trace.interrupted);
  // a rollback right after the reset completes
  b.trace = Trace();
  b.refill_count = 0;
  b.verify_until(60);
  b.setup.target_step = 40;
  b.alarm();
  b.run_rollback();
  check_sequence(log, b);
  log.end();
}

void test_split_idle(TestLog& log, uint32_t seed) {
  log.begin("split_mode_idle");
  Bench b(&log, seed);
  b.setup.active = false;
  b.reset();
  b.verify_until(40);
  for (int i = 0; i < 5; i++) {
    b.alarm();
    b.run(30);
  }
  log.check(b.trace.halt_in_split == 0 && b.trace.flushes == 0 && b.trace.unwind_starts == 0 &&
                b.trace.restore_order.empty() && b.trace.arms == 0 && b.trace.replay_starts == 0,
            "split mode activity");
  log.end();
}


enum class AlarmKind { kMain, kThird, kBoth };

struct ForwardCase {
  const char* name;
  AlarmKind alarm;
  bool vote_main;
  bool vote_check;
  bool vote_split;
  bool suspect;
  int pair_alarm_after;
  int sig_fault_core;
  int fallback;
  int minority;
  bool reused = false;
};

bool contiguous(const std::vector<uint64_t>& cycles, uint64_t first, uint64_t last) {
  if (cycles.size() != last - first + 1) return false;
  for (size_t i = 0; i < cycles.size(); i++) {
    if (cycles[i] != first + i) return false;
  }
  return true;
}

// one alarm in triple-core mode, checked against the forward recovery sequence table
void test_forward(TestLog& log, uint32_t seed, const ForwardCase& c) {
  log.begin(std::string("forward_") + c.name);
  Bench b(&log, seed);
  Setup& s = b.setup;
  s.triple = true;
  s.undo_entries = 40;
  s.replay_end_after = 2;
  s.vote_main = c.vote_main;
  s.vote_check = c.vote_check;
  s.vote_split = c.vote_split;
  s.suspect = c.suspect;
  if (c.sig_fault_core == 3) s.point_fault = 1ull << 21;
  if (c.sig_fault_core >= 0 && c.sig_fault_core < 3) s.sig_fault[c.sig_fault_core] = 1ull << 21;
  s.point_reused = c.reused;
  bool forward = c.fallback == 0;
  bool reached_restore = forward || c.fallback == 4;
  if (reached_restore) s.unwind_lengths = {4};
  uint64_t target_undo = s.target_undo;
  uint32_t serial = s.target_serial;
  b.expect_forward = forward;
  b.reset();
  b.verify_until(s.verified_steps);
  b.run(5);

  uint64_t t = b.cycle;
  b.want_alarm = c.alarm != AlarmKind::kThird;
  b.want_third = c.alarm != AlarmKind::kMain;
  b.tick();
  b.want_alarm = false;
  b.want_third = false;
  if (c.pair_alarm_after > 0) {
    b.run(c.pair_alarm_after - 1);
    b.alarm();
  }
  if (forward) b.model.horizon = c.reused ? s.target_step : s.fwd_step;
  b.run_rollback();
  const Trace& tr = b.trace;

  // freeze, donor and tap
  bool candidate = c.alarm != AlarmKind::kBoth;
  bool third_kind = c.alarm == AlarmKind::kThird;
  log.check(tr.marks == 1 && tr.mark_cycle == t && tr.mark_third == third_kind,
            "mark %d at %lu third %d", tr.marks, tr.mark_cycle, tr.mark_third);
  const std::vector<uint64_t>& frozen = third_kind ? tr.freeze_check : tr.freeze_third;
  const std::vector<uint64_t>& other = third_kind ? tr.freeze_third : tr.freeze_check;
  if (candidate) {
    log.check(contiguous(frozen, t, t + 3) && other.empty(), "freeze for %zu cycles from %lu",
              frozen.size(), frozen.empty() ? 0 : frozen.front());
  } else {
    log.check(frozen.empty() && other.empty(), "freeze after both alarms");
  }
  log.check(tr.donor_sel_wrong == 0, "donor select wrong in %d cycles", tr.donor_sel_wrong);
  bool tapped = forward || c.fallback == 4;
  log.check(tapped ? (tr.taps.size() == 1 && tr.taps[0] == t + 3) : tr.taps.empty(),
            "%zu taps, first at %lu", tr.taps.size(), tr.taps.empty() ? 0 : tr.taps[0]);

  // compare masks and the stream kept for the shadow
  log.check(tr.mask_from == (third_kind ? t + 2 : t), "cmp_mask from %lu", tr.mask_from);
  log.check(tr.third_mask_from == t + 2, "cmp_third_mask from %lu", tr.third_mask_from);
  if (third_kind) {
    uint64_t last = c.pair_alarm_after == 1 ? t + 1 : t + 2;
    log.check(contiguous(tr.extend, t, last), "stream kept in %zu cycles", tr.extend.size());
  } else {
    log.check(tr.extend.empty(), "stream kept after a main/checker alarm");
  }

  // decision and status
  uint64_t flush = tr.flush_cycle;
  uint64_t start = flush + 5;
  log.check(flush >= t + 2 && flush <= t + 8, "flush at T+%lu", flush - t);
  uint64_t decided = 0;
  if (c.fallback == 2) decided = t;
  if (c.fallback == 1 && c.pair_alarm_after > 0) decided = t + c.pair_alarm_after;
  if (c.fallback == 1 && c.pair_alarm_after == 0) decided = t + 2;
  if (c.fallback == 3 || c.fallback == 5) decided = t + 2;
  if (c.fallback == 4) decided = start + 64;
  if (forward) {
    log.check(tr.fallbacks == 0, "fallback %d code %d", tr.fallbacks, tr.fallback_code);
  } else {
    log.check(tr.fallbacks == 1 && tr.fallback_cycle == decided + 1 && tr.fallback_code == c.fallback,
              "fallback %d at %lu code %d, expected at %lu code %d", tr.fallbacks,
              tr.fallback_cycle, tr.fallback_code, decided + 1, c.fallback);
  }
  uint64_t end = tr.retire_cycle;
  if (forward) {
    log.check(contiguous(tr.forward_status, t + 1, end) && tr.rollback_status.empty(),
              "STATUS.FORWARD %zu cycles, STATUS.ROLLBACK %zu", tr.forward_status.size(),
              tr.rollback_status.size());
  } else if (candidate) {
    log.check(contiguous(tr.forward_status, t + 1, decided) &&
                  contiguous(tr.rollback_status, decided + 1, end),
              "STATUS.FORWARD %zu cycles, STATUS.ROLLBACK %zu from %lu", tr.forward_status.size(),
              tr.rollback_status.size(), tr.rollback_status.empty() ? 0 : tr.rollback_status[0]);
  } else {
    log.check(tr.forward_status.empty() && contiguous(tr.rollback_status, t + 1, end),
              "STATUS.FORWARD %zu cycles after both alarms", tr.forward_status.size());
  }
  bool third_report = c.alarm != AlarmKind::kMain;
  log.check(third_report ? (tr.alarm_third.size() == 1 && tr.alarm_third[0] == t)
                         : tr.alarm_third.empty(),
            "ALARM_THIRD reported %zu times", tr.alarm_third.size());

  // unwind, restore, signature check and validation
  log.check(tr.escalated == 0, "escalated %d", tr.escalated);
  if (reached_restore) {
    log.check(!tr.unwind_cycles.empty() && tr.unwind_cycles[0] == start &&
                  tr.unwind_targets[0] == s.fwd_undo,
              "first unwind at %lu to %x", tr.unwind_cycles.empty() ? 0 : tr.unwind_cycles[0],
              tr.unwind_targets.empty() ? 0 : tr.unwind_targets[0]);
    log.check(tr.restore_cycles.size() >= size_t(rb::kArchWords) &&
                  tr.restore_cycles[0] == start + 1 &&
                  tr.restore_cycles[rb::kArchWords - 1] == start + rb::kArchWords,
              "restore words from %lu", tr.restore_cycles.empty() ? 0 : tr.restore_cycles[0]);
  } else {
    log.check(tr.unwind_cycles.size() == 1 && tr.unwind_targets[0] == target_undo,
              "rollback unwind %zu to %x", tr.unwind_cycles.size(),
              tr.unwind_targets.empty() ? 0 : tr.unwind_targets[0]);
  }
  if (forward) {
    uint64_t a = start + 66;
    uint64_t point_step = c.reused ? s.target_step : s.fwd_step;
    uint32_t point_tag = c.reused ? serial : serial + 1;
    log.check(tr.validates.size() == 1 && tr.validates[0] == start + 65 && tr.drops.empty(),
              "validation %zu at %lu", tr.validates.size(),
              tr.validates.empty() ? 0 : tr.validates[0]);
    log.check(tr.restore_dones == 1 && tr.restore_done_cycle == start + 65, "restore done at %lu",
              tr.restore_done_cycle);
    log.check(tr.replay_starts == 1 && tr.replay_start_cycle == a && tr.replay_step == point_step &&
                  tr.replay_horizon == point_step &&
                  tr.replay_from == (c.reused ? s.target_replay : s.fwd_replay),
              "replay start at %lu step %lu horizon %lu from %x", tr.replay_start_cycle,
              tr.replay_step, tr.replay_horizon, tr.replay_from);
    log.check(tr.arms == 1 && tr.arm_cycle == a && tr.arm_tag == (point_tag & 0xFF),
              "arm at %lu tag %x", tr.arm_cycle, tr.arm_tag);
    log.check(tr.horizon_reqs == 1 && !tr.replay_seen, "past-horizon requests %d, replay %d",
              tr.horizon_reqs, tr.replay_seen);
    log.check(tr.resumed && tr.resume_cycle == a + 3, "resume at %lu, expected %lu",
              tr.resume_cycle, a + 3);
    log.check(tr.forwards == 1 && tr.forward_cycle == end + 1 && tr.forward_events == 1 &&
                  tr.minority == c.minority && tr.recovered == 0,
              "forward %d at %lu minority %d, recovered %d", tr.forwards, tr.forward_cycle,
              tr.minority, tr.recovered);
    log.check(tr.recovery_valid == 1 && tr.recovery_cycles == uint32_t(end - t),
              "recovery time %u span %lu", tr.recovery_cycles, end - t);
    std::printf("  %s: forward recovery in %u cycles\n", c.name, tr.recovery_cycles);
  } else {
    log.check(tr.forwards == 0 && tr.recovered == 1, "forward %d recovered %d", tr.forwards,
              tr.recovered);
    log.check(tr.validates.empty(), "recovery point validated %zu times", tr.validates.size());
  }
  if (c.fallback == 4) {
    log.check(tr.drops.size() == 1 && tr.drops[0] == start + 64, "drop at %lu",
              tr.drops.empty() ? 0 : tr.drops[0]);
    log.check(tr.unwind_cycles.size() == 2 && tr.unwind_cycles[1] == start + 65 &&
                  tr.unwind_targets[1] == target_undo,
              "second unwind %zu at %lu", tr.unwind_cycles.size(),
              tr.unwind_cycles.size() > 1 ? tr.unwind_cycles[1] : 0);
    log.check(tr.restore_cycles.size() == size_t(2 * rb::kArchWords) &&
                  tr.restore_cycles[rb::kArchWords] == start + 66,
              "second restore from %lu",
              tr.restore_cycles.size() > size_t(rb::kArchWords) ? tr.restore_cycles[rb::kArchWords]
                                                                 : 0);
  }
  log.end();
}

// a third-core alarm outside triple-core mode starts nothing
void test_third_outside_triple(TestLog& log, uint32_t seed) {
  log.begin("third_alarm_in_lockstep_mode");
  Bench b(&log, seed);
  b.reset();
  b.verify_until(60);
  b.raw_third = true;
  b.want_third = true;
  b.run(20);
  b.want_third = false;
  log.check(b.trace.marks == 0 && b.trace.freeze_third.empty() && b.trace.freeze_check.empty() &&
                b.trace.flushes == 0 && b.trace.alarm_third.empty(),
            "sequence started by a third-core alarm in lockstep mode");
  log.check(b.dut->cmp_third_mask, "third-core compares unmasked in lockstep mode");
  log.end();
}

// the recovery window stays open after a forward recovery until a later checkpoint is validated
void test_forward_window(TestLog& log, uint32_t seed, int variant) {
  static const char* names[] = {"forward_window_third_alarm", "forward_window_pair_alarm",
                                "forward_window_closed"};
  log.begin(names[variant]);
  Bench b(&log, seed);
  b.setup.triple = true;
  b.setup.vote_check = true;
  b.setup.unwind_lengths = {3};
  b.expect_forward = true;
  b.reset();
  b.verify_until(b.setup.verified_steps);
  b.run(5);
  b.want_third = true;
  b.tick();
  b.want_third = false;
  b.model.horizon = b.setup.fwd_step;
  b.run_rollback();
  log.check(b.trace.forwards == 1, "forward recoveries %d", b.trace.forwards);
  b.run(20);
  if (variant == 2) {
    b.valid = true;
    b.valid_step = b.setup.fwd_step;
    b.tick();
    b.valid = false;
    b.run(5);
  }
  uint64_t when = b.cycle;
  b.trace = Trace();
  b.refill_count = 0;
  b.setup.unwind_lengths = {3};
  if (variant == 1) {
    b.alarm();
  } else {
    b.want_third = true;
    b.tick();
    b.want_third = false;
  }
  b.run(variant == 2 ? 400 : 5);
  if (variant == 2) {
    log.check(b.trace.window == 0 && b.trace.escalated == 0 && b.trace.marks == 1 &&
                  b.trace.forwards == 1,
              "window escalation %d, new sequence %d, forward %d", b.trace.window, b.trace.marks,
              b.trace.forwards);
  } else {
    log.check(b.trace.window == 1 && b.trace.escalated == 1 && b.trace.marks == 0,
              "window escalation %d escalated %d", b.trace.window, b.trace.escalated);
    bool third = variant == 0;
    log.check(third ? (b.trace.alarm_third.size() == 1 && b.trace.alarm_third[0] == when)
                    : b.trace.alarm_third.empty(),
              "ALARM_THIRD reports %zu", b.trace.alarm_third.size());
    check_stop(log, b);
  }
  log.end();
}

// an uncorrectable restore word in the third core's decoder escalates by rule 6
void test_forward_third_uncorr(TestLog& log, uint32_t seed) {
  log.begin("forward_restore_third_uncorrectable");
  Bench b(&log, seed);
  b.setup.triple = true;
  b.setup.vote_main = true;
  b.setup.third_uncorr = true;
  b.setup.unwind_lengths = {2};
  b.expect_forward = true;
  b.reset();
  b.verify_until(b.setup.verified_steps);
  b.run(5);
  b.alarm();
  b.run_rollback();
  log.check(b.trace.uncorr == 1 && b.trace.escalated == 1 && b.trace.forwards == 0,
            "uncorrectable %d escalated %d forward %d", b.trace.uncorr, b.trace.escalated,
            b.trace.forwards);
  log.check(b.trace.escalation_cycle == b.third_uncorr_cycle, "escalation at %lu, word at %lu",
            b.trace.escalation_cycle, b.third_uncorr_cycle);
  check_stop(log, b);
  log.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_from_args(argc, argv, 1);
  TestLog log;
  test_rollback(log, seed, 0);
  test_rollback(log, seed, 1);
  test_rollback(log, seed, 256);
  test_past_horizon(log, seed);
  test_replay_then_end(log, seed);
  test_record_armed(log, seed);
  test_parked_access(log, seed);
  test_restore_words(log, seed);
  test_escalation(log, seed, Fault::kUndoUncorr, "undo_uncorrectable");
  test_escalation(log, seed, Fault::kReplayUncorr, "replay_uncorrectable");
  test_escalation(log, seed, Fault::kRecordUncorr, "record_uncorrectable");
  test_escalation(log, seed, Fault::kRestoreMain, "restore_main");
  test_escalation(log, seed, Fault::kRestoreCheck, "restore_checker");
  test_escalation(log, seed, Fault::kReplayMismatch, "replay_mismatch");
  test_escalation(log, seed, Fault::kGateMismatch, "record_mismatch");
  test_escalation(log, seed, Fault::kRetireArmed, "retire_while_armed");
  test_escalation(log, seed, Fault::kUndoCorr, "undo_corrected");
  test_escalation(log, seed, Fault::kReplayCorr, "replay_corrected");
  test_escalation(log, seed, Fault::kRecordCorr, "record_corrected");
  test_escalation(log, seed, Fault::kRequestCorr, "request_word_corrected");
  test_escalation(log, seed, Fault::kRequestUncorr, "request_word_uncorrectable");
  test_escalation(log, seed, Fault::kCommittedCorr, "record_corrected_after_commit");
  test_escalation(log, seed, Fault::kCommittedUncorr, "record_uncorrectable_after_commit");
  test_escalation(log, seed, Fault::kArmedDataUncorr, "record_data_uncorrectable_at_arm");
  test_escalation(log, seed, Fault::kUnarmedDataUncorr, "unarmed_data_uncorrectable");
  test_escalation(log, seed, Fault::kUnarmedDataCorr, "unarmed_data_corrected");
  test_escalation(log, seed, Fault::kTwoCorrected, "record_two_corrected");
  test_escalation(log, seed, Fault::kAnswerCorr, "record_corrected_at_answer");
  test_escalation(log, seed, Fault::kAnswerUncorr, "record_uncorrectable_at_answer");
  test_second_alarm(log, seed, true);
  test_second_alarm(log, seed, false);
  test_limit(log, seed, false);
  test_limit(log, seed, true);
  test_limit_at_replay_start(log, seed);
  test_outside_wait(log, seed, WaitKind::kNewAccess, "not_counting_new_access");
  test_outside_wait(log, seed, WaitKind::kWfi, "not_counting_wfi");
  test_outside_wait(log, seed, WaitKind::kWfiInReplay, "counts_wfi_in_replay");
  test_outside_wait(log, seed, WaitKind::kInHalt, "counts_waits_in_halt");
  test_reset_during_rollback(log, seed);
  test_split_idle(log, seed);
  static const ForwardCase forward_cases[] = {
      {"main_minority", AlarmKind::kMain, false, true, false, false, 0, -1, 0, 0},
      {"checker_minority", AlarmKind::kMain, true, false, false, false, 0, -1, 0, 1},
      {"third_minority", AlarmKind::kThird, false, false, false, false, 0, -1, 0, 2},
      {"no_majority", AlarmKind::kMain, false, false, false, false, 0, -1, 1, -1},
      {"vote_both", AlarmKind::kMain, true, true, false, false, 0, -1, 1, -1},
      {"both_alarms", AlarmKind::kBoth, false, true, false, false, 0, -1, 2, -1},
      {"split", AlarmKind::kMain, false, false, true, false, 0, -1, 3, -1},
      {"dtcm_write", AlarmKind::kMain, false, true, false, true, 0, -1, 5, -1},
      {"dtcm_checker_minority", AlarmKind::kMain, true, false, false, true, 0, -1, 0, 1},
      {"pair_alarm_t1", AlarmKind::kThird, false, false, false, false, 1, -1, 1, -1},
      {"pair_alarm_t2", AlarmKind::kThird, false, false, false, false, 2, -1, 1, -1},
      {"signature_main", AlarmKind::kMain, false, true, false, false, 0, 0, 4, -1},
      {"signature_checker", AlarmKind::kThird, false, false, false, false, 0, 1, 4, -1},
      {"signature_third", AlarmKind::kMain, true, false, false, false, 0, 2, 4, -1},
      {"copy_main_minority", AlarmKind::kMain, false, true, false, false, 0, 3, 4, -1},
      {"copy_checker_minority", AlarmKind::kMain, true, false, false, false, 0, 3, 4, -1},
      {"copy_third_minority", AlarmKind::kThird, false, false, false, false, 0, 3, 4, -1},
      {"reused_point", AlarmKind::kMain, false, true, false, false, 0, 3, 0, 0, true},
  };
  for (const ForwardCase& c : forward_cases) test_forward(log, seed, c);
  test_third_outside_triple(log, seed);
  test_forward_window(log, seed, 0);
  test_forward_window(log, seed, 1);
  test_forward_window(log, seed, 2);
  test_forward_third_uncorr(log, seed);
  return log.finish("tb_rb");
}
