#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcw_undo_log.h"
#include "Vcw_undo_log___024root.h"
#include "undo_model.h"
#include "verilated.h"

namespace {

// the tap delivers a store's old word two cycles after the tcm accepted it
constexpr int kTapDelay = 2;
// stored entry bits: data word and its check byte, then address and its check byte
constexpr int kDataCodeBits = 72;
constexpr int kEntryBits = kDataCodeBits + undo::kAddrBits + 8;
// start, read, decode, write-back and done registers, then the cycle that sees done
constexpr uint64_t kUnwindOverhead = 5;

struct Store {
  bool valid = false;
  uint16_t addr = 0;
  uint64_t data = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    dut_ = std::make_unique<Vcw_undo_log>(ctx_.get());
    tap_.assign(kTapDelay, Store{});
    reset(3);
  }

  ~Bench() { dut_->final(); }

  int errors = 0;
  uint64_t cycle = 0;
  undo::Model model;
  bool active = true;
  double store_rate = 0.0;
  double ready_rate = 1.0;

  void error(const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  uint64_t random64() { return rng_(); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  unsigned below(unsigned n) { return unsigned(rng_() % n); }

  void reset(int cycles) {
    dut_->rst_n = 0;
    drive_idle();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->app_ready) error("app_ready in reset");
      if (dut_->tcm_valid) error("tcm_valid in reset");
      dut_->clk = 1;
      dut_->eval();
    }
    dut_->rst_n = 1;
    model.reset();
    tap_.assign(kTapDelay, Store{});
    in_flight_ = 0;
    skip_.clear();
    settled_ = false;
    pending_free_ = false;
    unwinding_ = false;
    expected_.clear();
    stop_ = false;
    stop_at_ = ~uint64_t(0);
    stop_on_uncorr = false;
    held_at_stop_ = false;
    writes_after_stop = 0;
  }

  void drive_idle() {
    dut_->cfg_active = active;
    dut_->app_valid = 0;
    dut_->app_addr = 0;
    dut_->app_data = 0;
    dut_->free_valid = 0;
    dut_->free_pos = 0;
    dut_->unwind_start = 0;
    dut_->unwind_stop = 0;
    dut_->unwind_to = 0;
    dut_->tcm_ready = 0;
    dut_->ret_valid = 0;
    dut_->fwd_mark = 0;
    dut_->fwd_third = 0;
    dut_->fwd_donor_event = 0;
  }

  // one clock cycle with the stimulus chosen by the test
  void step() {
    const Store tap = tap_.front();
    tap_.pop_front();
    dut_->cfg_active = active;
    dut_->app_valid = tap.valid;
    dut_->app_addr = tap.addr;
    dut_->app_data = tap.data;
    dut_->free_valid = pending_free_;
    dut_->free_pos = free_pos_;
    dut_->unwind_start = start_now_;
    dut_->unwind_to = unwind_to_;
    dut_->tcm_ready = chance(ready_rate);
    if (cycle == stop_at_) begin_stop();
    dut_->unwind_stop = stop_;
    dut_->clk = 0;
    dut_->eval();

    // the controller escalates in the cycle that brings an uncorrectable report
    if (stop_on_uncorr && !stop_ && dut_->err_uncorr) {
      begin_stop();
      dut_->unwind_stop = 1;
      dut_->eval();
    }
    if (stop_ && cycle == stop_cycle_) {
      held_at_stop_ = dut_->tcm_valid && !dut_->tcm_ready;
      held_addr_ = dut_->tcm_addr;
      held_data_ = dut_->tcm_data;
    }
    if (stop_ && cycle > stop_cycle_) check_stopped();

    // tcm side: accept a store only while the log has room
    Store accepted;
    if (store_rate > 0.0 && chance(store_rate) && dut_->app_ready) {
      accepted.valid = true;
      accepted.addr = uint16_t(random64() & ((1u << undo::kAddrBits) - 1));
      accepted.data = random64();
      in_flight_++;
    }
    if (!dut_->app_ready && settled_ && !dut_->unwind_busy && !start_now_) {
      // refused only when a store accepted now could find the log full
      if (!active || model.occupancy() + in_flight_ + 1 < undo::kDepth - 1) error("app_ready low with room");
    }
    tap_.push_back(accepted);

    // reference
    if (tap.valid) {
      in_flight_--;
      if (active && !model.append(tap.addr, tap.data)) error("append beyond the depth");
    }
    if (pending_free_) model.free(free_pos_);
    if (start_now_) {
      expected_.clear();
      for (const undo::Entry& entry : model.unwind(unwind_to_)) expected_.push_back(entry);
      unwinding_ = true;
      unwind_writes = 0;
      write_gaps = 0;
      corr_seen = 0;
      uncorr_seen = 0;
    }
    if (dut_->tcm_valid && dut_->tcm_ready) {
      if (unwind_writes > 0 && last_write_ + 1 != cycle) write_gaps++;
      last_write_ = cycle;
      check_write();
    }
    if (dut_->err_corr) corr_seen++;
    if (dut_->err_uncorr) uncorr_seen++;
    // a checkpoint tap in this cycle latches head, which must count every store performed two
    // or more cycles ago
    if (!unwinding_ && !dut_->unwind_busy && !start_now_ && dut_->head != (active ? model.head : 0)) {
      error("head differs from the model");
    }
    if (dut_->unwind_done) {
      if (!unwinding_) error("unwind_done without an unwind");
      std::deque<undo::Entry> left;
      for (const undo::Entry& entry : expected_) {
        if (!skip_.count(entry.pos)) left.push_back(entry);
      }
      expected_.swap(left);
      if (!expected_.empty()) error("unwind_done with entries left");
      unwinding_ = false;
      done_seen = true;
    }

    dut_->clk = 1;
    dut_->eval();
    cycle++;
    pending_free_ = false;
    start_now_ = false;
    // the first cycle after reset refuses stores, later ones must not without cause
    settled_ = true;

    // high is defined again once the unwind is done
    if (!unwinding_ && !dut_->unwind_busy && dut_->high != (active && model.high())) {
      error("high differs from the model");
    }
  }

  // a write presented in the stop cycle completes, and nothing else follows it
  void check_stopped() {
    if (dut_->tcm_valid) {
      if (!held_at_stop_ || writes_after_stop > 0) {
        error("new unwind write after the stop");
      } else if (dut_->tcm_addr != held_addr_ || dut_->tcm_data != held_data_) {
        error("held write changed after the stop");
      }
      if (dut_->tcm_ready) writes_after_stop++;
    }
    if (dut_->unwind_done && cycle > stop_cycle_ + 1) error("unwind_done after the stop");
    if ((dut_->err_corr || dut_->err_uncorr) && cycle > stop_cycle_ + 1) error("error report after the stop");
  }

  // from this cycle on, as the rollback controller holds it until reset
  void begin_stop() {
    stop_ = true;
    stop_cycle_ = cycle;
  }

  void stop_after(uint64_t cycles) { stop_at_ = cycle + cycles; }
  bool stopped() const { return stop_; }
  bool held_at_stop() const { return held_at_stop_; }

  void check_write() {
    unwind_writes++;
    while (!expected_.empty() && skip_.count(expected_.front().pos)) expected_.pop_front();
    if (expected_.empty()) {
      error("unwind write with no entry left");
      return;
    }
    const undo::Entry entry = expected_.front();
    expected_.pop_front();
    if (dut_->tcm_addr != entry.addr || dut_->tcm_data != entry.data) {
      char text[160];
      std::snprintf(text, sizeof text, "unwind write pos %u: got %04x %016llx, want %04x %016llx", entry.pos,
                    unsigned(dut_->tcm_addr), (unsigned long long)dut_->tcm_data, entry.addr,
                    (unsigned long long)entry.data);
      error(text);
    }
  }

  void free(unsigned pos) {
    pending_free_ = true;
    free_pos_ = pos;
  }

  // stops the stores and lets the tap drain, as the halted core does before an unwind
  void drain() {
    const double rate = store_rate;
    store_rate = 0.0;
    for (int i = 0; i < kTapDelay + 1; i++) step();
    store_rate = rate;
  }

  void begin_unwind(unsigned to) {
    start_now_ = true;
    unwind_to_ = to;
    done_seen = false;
  }

  // returns the cycles from start to done
  uint64_t unwind(unsigned to, uint64_t limit) {
    begin_unwind(to);
    uint64_t cycles = 0;
    while (!done_seen && cycles < limit) {
      step();
      cycles++;
    }
    if (!done_seen) error("unwind did not finish");
    while (!expected_.empty() && skip_.count(expected_.front().pos)) expected_.pop_front();
    if (!expected_.empty()) error("entries not written back");
    skip_.clear();
    if (dut_->unwind_busy) error("busy after done");
    if (head() != to) error("head after the unwind");
    return cycles;
  }

  // the rollback controller writes nothing for an entry it escalates
  void skip(unsigned pos) { skip_.insert(pos); }

  void flip(unsigned pos, int bit) {
    auto& mem = dut_->rootp->cw_undo_log__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    mem[pos % undo::kDepth][bit / 32] ^= 1u << (bit % 32);
  }

  // head with no append in the cycle
  unsigned head() {
    dut_->app_valid = 0;
    dut_->clk = 0;
    dut_->eval();
    return dut_->head;
  }

  bool app_ready() {
    dut_->clk = 0;
    dut_->eval();
    return dut_->app_ready;
  }

  Vcw_undo_log* dut() { return dut_.get(); }

  unsigned unwind_writes = 0;
  unsigned write_gaps = 0;
  unsigned corr_seen = 0;
  unsigned uncorr_seen = 0;
  bool done_seen = false;
  bool stop_on_uncorr = false;
  unsigned writes_after_stop = 0;

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vcw_undo_log> dut_;
  std::deque<Store> tap_;
  unsigned in_flight_ = 0;
  bool pending_free_ = false;
  unsigned free_pos_ = 0;
  bool start_now_ = false;
  unsigned unwind_to_ = 0;
  bool unwinding_ = false;
  std::deque<undo::Entry> expected_;
  std::set<unsigned> skip_;
  bool settled_ = false;
  uint64_t last_write_ = 0;
  bool stop_ = false;
  uint64_t stop_at_ = ~uint64_t(0);
  uint64_t stop_cycle_ = 0;
  bool held_at_stop_ = false;
  uint16_t held_addr_ = 0;
  uint64_t held_data_ = 0;
};

// stores until the log refuses them
unsigned fill(Bench& bench, unsigned limit, double rate = 1.0) {
  bench.store_rate = rate;
  unsigned refused = 0;
  for (unsigned i = 0; i < limit && refused < 8; i++) {
    refused = bench.app_ready() ? 0 : refused + 1;
    bench.step();
  }
  bench.drain();
  bench.store_rate = 0.0;
  return bench.model.occupancy();
}

int test_fill(Bench& bench) {
  const unsigned occupancy = fill(bench, 2000);
  std::printf("filled to %u entries\n", occupancy);
  if (occupancy != undo::kDepth) bench.error("a full-rate stream does not fill the log");
  if (!bench.dut()->high) bench.error("high not asserted when full");
  if (bench.app_ready()) bench.error("app_ready with a full log");

  // a validation frees the older half, stores resume
  const unsigned half = (bench.model.tail + undo::kDepth / 2) % undo::kPosMod;
  bench.free(half);
  bench.step();
  bench.step();
  if (bench.dut()->high) bench.error("high after the free");
  if (!bench.app_ready()) bench.error("app_ready low after the free");
  const unsigned refilled = fill(bench, 2000);
  if (refilled != undo::kDepth) bench.error("refill does not reach the depth");

  // frees up to the head empty the log
  bench.free(bench.model.head);
  bench.step();
  bench.step();
  if (bench.model.occupancy() != 0) bench.error("model not empty");
  if (!bench.app_ready()) bench.error("app_ready low on an empty log");

  // gaps between stores leave one of them unseen by the log when it decides
  for (int round = 0; round < 40; round++) {
    const unsigned filled = fill(bench, 4000, 0.3 + 0.1 * (round % 7));
    if (filled < undo::kHigh || filled > undo::kDepth) bench.error("random-rate fill");
    bench.free(bench.model.head);
    bench.step();
  }
  return bench.errors;
}

int test_unwind_sizes(Bench& bench, double ready_rate) {
  const unsigned sizes[] = {0, 1, 2, 3, 17, undo::kDepth};
  for (unsigned size : sizes) {
    bench.free(bench.model.head);
    bench.step();
    const unsigned target = bench.model.head;
    if (size == undo::kDepth) {
      fill(bench, 2000);
    } else {
      bench.store_rate = 1.0;
      while (bench.model.occupancy() + 2 < size) bench.step();
      bench.store_rate = 0.0;
      bench.drain();
      while (bench.model.occupancy() < size) {
        bench.store_rate = 1.0;
        bench.step();
        bench.store_rate = 0.0;
        bench.drain();
      }
    }
    if (bench.model.occupancy() != size) bench.error("setup size");
    bench.ready_rate = ready_rate;
    const uint64_t cycles = bench.unwind(target, 4 * size + 100);
    bench.ready_rate = 1.0;
    std::printf("unwind of %u entries, ready %.2f: %llu cycles, %u writes\n", size, ready_rate,
                (unsigned long long)cycles, bench.unwind_writes);
    if (bench.unwind_writes != size) bench.error("unwind write count");
    if (ready_rate == 1.0 && (cycles > size + kUnwindOverhead || bench.write_gaps != 0)) {
      bench.error("unwind slower than one entry a cycle");
    }
  }
  return bench.errors;
}

// a log of exactly size entries after a fresh target, which it returns
unsigned prepare(Bench& bench, unsigned size) {
  bench.free(bench.model.head);
  bench.step();
  const unsigned target = bench.model.head;
  if (size == undo::kDepth) {
    fill(bench, 2000);
  } else {
    bench.store_rate = 1.0;
    while (bench.model.occupancy() + 2 < size) bench.step();
    bench.store_rate = 0.0;
    bench.drain();
    while (bench.model.occupancy() < size) {
      bench.store_rate = 1.0;
      bench.step();
      bench.store_rate = 0.0;
      bench.drain();
    }
  }
  if (bench.model.occupancy() != size) bench.error("setup size");
  return target;
}

// the functional reset that follows the safe state, after which no unwind write may appear
void reset_after_stop(Bench& bench) {
  bench.reset(1 + int(bench.below(3)));
  bench.ready_rate = 1.0;
  for (int i = 0; i < 20; i++) {
    if (bench.dut()->tcm_valid) bench.error("unwind write after the functional reset");
    bench.step();
  }
}

// escalation at any point of an unwind, with the tcm holding off writes
int test_stop(Bench& bench) {
  unsigned held = 0;
  unsigned cut = 0;
  unsigned at_start = 0;
  for (int round = 0; round < 80; round++) {
    const unsigned size = 1 + bench.below(round % 4 == 0 ? undo::kDepth : 40);
    const unsigned target = prepare(bench, size);
    bench.ready_rate = 0.2 + 0.2 * bench.below(5);
    const unsigned delay = round % 10 == 0 ? 0 : bench.below(unsigned(size / bench.ready_rate) + 8);
    bench.begin_unwind(target);
    bench.stop_after(delay);
    for (unsigned i = 0; i < delay + 300; i++) bench.step();

    // the writes are the newest entries in order, up to the one presented at the stop
    const unsigned before = bench.unwind_writes - bench.writes_after_stop;
    if (bench.writes_after_stop != (bench.held_at_stop() ? 1u : 0u)) bench.error("held write not completed");
    if (bench.unwind_writes > size) bench.error("more writes than entries");
    if (delay == 0 && bench.unwind_writes != 0) bench.error("unwind written after a stop in its start cycle");
    if (delay != 0 && bench.unwind_writes < size && !bench.dut()->unwind_busy) {
      bench.error("log not held busy after the stop");
    }
    held += bench.held_at_stop();
    cut += bench.unwind_writes < size;
    at_start += delay == 0;
    if (bench.errors) {
      std::printf("round %d: size %u stop after %u, %u writes before it, held %d\n", round, size, delay, before,
                  bench.held_at_stop());
      break;
    }
    reset_after_stop(bench);
  }
  std::printf("stopped unwinds: %u cut short, %u with a held write, %u stopped at the start\n", cut, held, at_start);
  if (held == 0 || cut == 0 || at_start == 0) bench.error("stop cases not reached");
  return bench.errors;
}

// an uncorrectable entry in mid-unwind, the controller stopping at its report
int test_uncorrectable(Bench& bench) {
  unsigned held = 0;
  for (int round = 0; round < 40; round++) {
    const unsigned size = 2 + bench.below(round % 5 == 0 ? undo::kDepth - 1 : 60);
    const unsigned target = prepare(bench, size);
    const unsigned newer = bench.below(size);
    const undo::Entry bad = bench.model.entries[size - 1 - newer];
    const bool data_word = bench.chance(0.5);
    const int base = data_word ? 0 : kDataCodeBits;
    const int width = data_word ? kDataCodeBits : kEntryBits - kDataCodeBits;
    const int first = int(bench.below(unsigned(width)));
    const int second = (first + 1 + int(bench.below(unsigned(width - 1)))) % width;
    bench.flip(bad.pos, base + first);
    bench.flip(bad.pos, base + second);
    bench.skip(bad.pos);

    bench.ready_rate = bench.chance(0.5) ? 1.0 : 0.2 + 0.2 * bench.below(4);
    bench.stop_on_uncorr = true;
    bench.begin_unwind(target);
    for (unsigned i = 0; i < 8 * size + 300; i++) bench.step();

    // exactly the entries newer than the uncorrectable one are written back
    if (!bench.stopped() || bench.uncorr_seen != 1) bench.error("uncorrectable entry not reported once");
    if (bench.unwind_writes != newer) {
      std::printf("round %d: size %u, %u newer entries, %u writes\n", round, size, newer, bench.unwind_writes);
      bench.error("writes around the uncorrectable entry");
    }
    if (bench.writes_after_stop != (bench.held_at_stop() ? 1u : 0u)) bench.error("held write not completed");
    held += bench.held_at_stop();
    if (bench.errors) break;
    reset_after_stop(bench);
  }
  std::printf("uncorrectable entries: %u stops with a held write\n", held);
  return bench.errors;
}

int test_random(Bench& bench) {
  std::vector<unsigned> boundaries;
  for (int round = 0; round < 60; round++) {
    bench.store_rate = 0.2 + 0.8 * (bench.below(5) / 4.0);
    const unsigned length = 20 + bench.below(300);
    for (unsigned i = 0; i < length; i++) {
      if (bench.chance(0.02)) boundaries.push_back(bench.model.head);
      // validation of an earlier boundary
      if (!boundaries.empty() && bench.chance(0.01)) {
        const unsigned pos = boundaries[bench.below(unsigned(boundaries.size()))];
        if (bench.model.holds(pos) && undo::Model::offset(bench.model.tail, pos) <=
                                          undo::Model::offset(bench.model.tail, bench.model.head)) {
          bench.free(pos);
        }
      }
      bench.step();
      std::vector<unsigned> kept;
      for (unsigned pos : boundaries) {
        if (bench.model.holds(pos)) kept.push_back(pos);
      }
      boundaries.swap(kept);
    }
    bench.drain();
    if (bench.chance(0.5)) {
      unsigned target = bench.model.tail;
      if (!boundaries.empty() && bench.chance(0.7)) target = boundaries[bench.below(unsigned(boundaries.size()))];
      if (!bench.model.holds(target)) target = bench.model.head;
      bench.ready_rate = 0.3 + 0.7 * bench.chance(0.5);
      const unsigned size = undo::Model::offset(target, bench.model.head);
      bench.unwind(target, 8 * size + 100);
      bench.ready_rate = 1.0;
      bench.free(target);
      boundaries.clear();
    }
  }
  return bench.errors;
}

int test_ecc(Bench& bench) {
  for (int round = 0; round < 40; round++) {
    bench.free(bench.model.head);
    bench.step();
    const unsigned target = bench.model.head;
    bench.store_rate = 1.0;
    const unsigned wanted = 4 + bench.below(60);
    while (bench.model.occupancy() < wanted) bench.step();
    bench.store_rate = 0.0;
    bench.drain();
    const unsigned size = bench.model.occupancy();
    unsigned singles = 0;
    unsigned doubles = 0;
    for (const undo::Entry& entry : bench.model.entries) {
      const unsigned kind = bench.below(4);
      if (kind == 1) {
        bench.flip(entry.pos, int(bench.below(kEntryBits)));
        singles++;
      } else if (kind == 2) {
        // two bits of one codeword
        const bool data_word = bench.chance(0.5);
        const int base = data_word ? 0 : kDataCodeBits;
        const int width = data_word ? kDataCodeBits : kEntryBits - kDataCodeBits;
        const int first = int(bench.below(unsigned(width)));
        const int second = (first + 1 + int(bench.below(unsigned(width - 1)))) % width;
        bench.flip(entry.pos, base + first);
        bench.flip(entry.pos, base + second);
        bench.skip(entry.pos);
        doubles++;
      }
    }
    bench.ready_rate = bench.chance(0.5) ? 1.0 : 0.5;
    bench.unwind(target, 8 * size + 100);
    bench.step();
    bench.ready_rate = 1.0;
    if (bench.corr_seen != singles) bench.error("corrected error count");
    if (bench.uncorr_seen != doubles) bench.error("uncorrectable error count");
    if (bench.unwind_writes != size - doubles) {
      std::printf("size %u singles %u doubles %u writes %u corr %u uncorr %u\n", size, singles, doubles,
                  bench.unwind_writes, bench.corr_seen, bench.uncorr_seen);
      bench.error("writes with errors");
    }
  }
  return bench.errors;
}

int test_reset(Bench& bench) {
  for (int round = 0; round < 20; round++) {
    // reset while appending, or part way through an unwind
    bench.store_rate = 1.0;
    const unsigned length = 5 + bench.below(200);
    for (unsigned i = 0; i < length; i++) bench.step();
    if (round % 2 == 1) {
      bench.drain();
      bench.store_rate = 0.0;
      bench.ready_rate = 0.5;
      bench.begin_unwind(bench.model.tail);
      const unsigned partial = 2 + bench.below(length / 2 + 1);
      for (unsigned i = 0; i < partial; i++) bench.step();
    }
    bench.reset(1 + int(bench.below(3)));
    if (bench.head() != 0 || bench.dut()->unwind_busy || bench.dut()->tcm_valid || bench.dut()->high) {
      bench.error("state after reset");
    }

    // a store offered from the first cycle after reset waits at most one cycle
    bench.ready_rate = 1.0;
    bench.store_rate = 1.0;
    bench.step();
    bench.step();
    bench.store_rate = 0.0;
    bench.drain();
    if (bench.model.occupancy() == 0) bench.error("no store accepted after reset");
    const unsigned size = bench.model.occupancy();
    bench.unwind(0, 4 * size + 20);
    if (bench.unwind_writes != size) bench.error("unwind after reset");
    bench.free(0);
    bench.step();
  }
  return bench.errors;
}

int test_split(Bench& bench) {
  bench.active = false;
  bench.reset(2);
  bench.store_rate = 1.0;
  for (int i = 0; i < 600; i++) {
    if (!bench.app_ready() && i > 1) bench.error("app_ready low in split mode");
    bench.step();
  }
  bench.drain();
  if (bench.head() != 0 || bench.dut()->high) bench.error("split mode keeps entries");
  return bench.errors;
}

}  // namespace


// Position of a forward recovery point. Appends and retirements at random in the cycles before the
// alarm, the mark in the alarm cycle T, appends from the draining core for up to 12 more cycles, then
// the unwind to the position. The expected position follows the specification: the entries appended
// before the recovery cycle C, plus the entry of C when the main core retired in C-1, plus the entry
// of C+1 when the donor shows its event.
int test_forward(uint64_t seed) {
  std::mt19937_64 rng(seed);
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  auto dut = std::make_unique<Vcw_undo_log>(ctx.get());
  int errors = 0;
  uint64_t cycles = 0;
  int largest = 0;
  int suspects = 0;
  auto tick = [&]() {
    dut->clk = 0;
    dut->eval();
    ctx->timeInc(1);
    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);
    cycles++;
  };
  auto fail = [&](const char* what, int trial, long a, long b) {
    if (errors < 20) std::printf("ERROR trial %d: %s %ld expected %ld\n", trial, what, a, b);
    errors++;
  };

  for (int trial = 0; trial < 400; trial++) {
    dut->rst_n = 0;
    dut->cfg_active = 1;
    dut->app_valid = 0;
    dut->free_valid = 0;
    dut->unwind_start = 0;
    dut->unwind_stop = 0;
    dut->tcm_ready = 1;
    dut->ret_valid = 0;
    dut->fwd_mark = 0;
    dut->fwd_third = 0;
    dut->fwd_donor_event = 0;
    for (int i = 0; i < 3; i++) tick();
    dut->rst_n = 1;
    for (int i = 0; i < 3; i++) tick();

    bool third = rng() & 1;
    int before = 8 + int(rng() % 20);
    int drain = int(rng() % 13);
    double rate = 0.2 + 0.6 * double(rng() % 100) / 100.0;
    std::vector<bool> app;
    std::vector<bool> ret;
    std::vector<std::pair<uint16_t, uint64_t>> entries;
    auto append = [&](bool on) {
      dut->app_valid = on;
      if (on) {
        uint16_t addr = uint16_t(rng() & ((1u << undo::kAddrBits) - 1));
        uint64_t data = rng();
        dut->app_addr = addr;
        dut->app_data = data;
        entries.push_back({addr, data});
      }
      app.push_back(on);
    };

    // history before the alarm, the alarm cycle T with the mark, and the drain after it
    uint64_t t = uint64_t(before);
    for (uint64_t c = 0; c <= t + uint64_t(drain); c++) {
      append(double(rng() % 1000) / 1000.0 < rate);
      bool r = (rng() & 1) != 0;
      dut->ret_valid = r;
      ret.push_back(r);
      dut->fwd_mark = c == t;
      dut->fwd_third = third;
      tick();
    }
    dut->app_valid = 0;
    dut->fwd_mark = 0;
    dut->ret_valid = 0;

    // the donor's event is held from T on, and the position is read three cycles after T
    bool donor = (rng() & 1) != 0;
    dut->fwd_donor_event = donor;
    dut->clk = 0;
    dut->eval();
    uint64_t c_cycle = third ? t - 2 : t - 4;
    uint32_t base = 0;
    for (uint64_t c = 0; c < c_cycle; c++) base += app[c];
    bool first = app[c_cycle] && ret[c_cycle - 1];
    bool second = app[c_cycle + 1] && donor;
    uint32_t want = base + first + second;
    if (dut->fwd_pos != want) fail("position", trial, dut->fwd_pos, want);
    if (bool(dut->fwd_suspect) != (first || second)) {
      fail("suspect", trial, dut->fwd_suspect, first || second);
    }
    suspects += first || second;

    // unwind to the position: the entries after it, newest first, and never more than the alarm
    // and the drain can append
    uint32_t head = uint32_t(entries.size());
    int count = int(head - want);
    largest = count > largest ? count : largest;
    if (count > 17) fail("entries to unwind", trial, count, 17);
    dut->unwind_start = 1;
    dut->unwind_to = want;
    tick();
    dut->unwind_start = 0;
    int next = int(head) - 1;
    for (int i = 0; i < 60 && !dut->unwind_done; i++) {
      dut->clk = 0;
      dut->eval();
      if (dut->tcm_valid) {
        if (next < int(want)) {
          fail("write below the position", trial, next, want);
        } else if (dut->tcm_addr != entries[next].first || dut->tcm_data != entries[next].second) {
          fail("written entry", trial, next, next);
        }
        next--;
      }
      tick();
    }
    if (next != int(want) - 1) fail("entries written back", trial, int(head) - 1 - next, count);
    tick();
    if (dut->head != want) fail("head after the unwind", trial, dut->head, want);
  }
  std::printf("forward: largest unwind %d entries, %d positions with a conditional entry\n", largest,
              suspects);
  dut->final();
  return errors;
}

int main(int argc, char** argv) {
  std::string test = "random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "--test=", 7)) test = argv[i] + 7;
    if (!std::strncmp(argv[i], "--seed=", 7)) seed = std::strtoull(argv[i] + 7, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  Bench bench(seed);
  int errors = 0;
  if (test == "fill") {
    errors = test_fill(bench);
  } else if (test == "unwind") {
    errors = test_unwind_sizes(bench, 1.0);
  } else if (test == "unwind_backpressure") {
    errors = test_unwind_sizes(bench, 0.4);
  } else if (test == "random") {
    errors = test_random(bench);
  } else if (test == "ecc") {
    errors = test_ecc(bench);
  } else if (test == "reset") {
    errors = test_reset(bench);
  } else if (test == "stop") {
    errors = test_stop(bench);
  } else if (test == "uncorrectable") {
    errors = test_uncorrectable(bench);
  } else if (test == "split") {
    errors = test_split(bench);
  } else if (test == "forward") {
    errors = test_forward(seed);
  } else {
    std::printf("ERROR unknown test %s\n", test.c_str());
    return 2;
  }
  std::printf("%s undo %s seed %llu, %llu cycles, %d errors\n", errors ? "FAIL" : "PASS", test.c_str(),
              (unsigned long long)seed, (unsigned long long)bench.cycle, errors);
  return errors ? 1 : 0;
}
