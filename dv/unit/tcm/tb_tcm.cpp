#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcw_tcm.h"
#include "Vcw_tcm___024root.h"
#include "tcm_model.h"
#include "verilated.h"

#ifndef TB_TCM_ID
#define TB_TCM_ID 0
#endif

using tcm::Memory;

namespace {

constexpr int kInitCycles = tcm::kRows + 1;
constexpr int kWaitBound = 15 + 3;

struct DataReq {
  bool valid = false;
  uint16_t addr = 0;
  int size = 0;
  bool write = false;
  int amo = 0;
  uint64_t wdata = 0;
  uint64_t first = 0;
  bool rmw() const { return write || amo != tcm::kAmoNone; }
};

struct FetchReq {
  bool valid = false;
  uint16_t word = 0;
};

struct WinReq {
  bool valid = false;
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  int strb = 0;
  int inject = 0;
  uint64_t first = 0;
};

struct UnwindReq {
  bool valid = false;
  uint16_t word = 0;
  uint64_t data = 0;
};

struct Batch {
  uint64_t cycle = 0;
  bool data = false;
  bool fetch = false;
  bool win = false;
  bool unwind = false;
  DataReq data_req;
  FetchReq fetch_req;
  WinReq win_req;
  UnwindReq unwind_req;
};

// traffic mix of one test phase, probabilities per cycle
struct Traffic {
  double data = 0.0;
  double fetch = 0.0;
  double win = 0.0;
  double win_write = 0.5;
  double inject = 0.0;
  double unwind = 0.0;
  double undo_ready = 1.0;
  double hot = 0.7;
  int bank = -1;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vcw_tcm(context)), rng_(seed), memory_(TB_TCM_ID), seed_(seed) {
    auto* root = dut_->rootp;
    ram_[0] = &root->cw_tcm__DOT__gen_bank__BRA__0__KET____DOT__u_bank__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    ram_[1] = &root->cw_tcm__DOT__gen_bank__BRA__1__KET____DOT__u_bank__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    ram_[2] = &root->cw_tcm__DOT__gen_bank__BRA__2__KET____DOT__u_bank__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    ram_[3] = &root->cw_tcm__DOT__gen_bank__BRA__3__KET____DOT__u_bank__DOT__u_ram__DOT__gen_model__DOT__ram_mem;
    for (int i = 0; i < 24; ++i) hot_.push_back(static_cast<uint16_t>(rng_() % tcm::kWords));
    // neighbours in one bank and the same row in every bank
    hot_.push_back(5);
    hot_.push_back(6);
    for (int b = 0; b < tcm::kBanks; ++b) hot_.push_back(static_cast<uint16_t>(b * tcm::kRows + 7));
    idle_inputs();
  }

  ~Bench() { dut_->final(); }

  int errors() const { return errors_; }
  uint64_t seed() const { return seed_; }
  uint64_t cycle() const { return cycle_; }
  Memory& model() { return memory_; }

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors_ < 20) {
      std::printf("ERROR cycle %llu: ", static_cast<unsigned long long>(cycle_));
      std::printf(format, args...);
      std::printf("\n");
    }
    ++errors_;
  }

  // reset control
  void por() {
    dut_->por_rst_n = 0;
    dut_->rst_n = 0;
    in_reset_ = true;
    drop_pending();
    for (int i = 0; i < 3; ++i) step();
    dut_->por_rst_n = 1;
    dut_->rst_n = 1;
    in_reset_ = false;
  }

  // the reset wrapper warns for quiet_cycles before the functional reset
  void functional_reset(int quiet_cycles, int reset_cycles) {
    quiesce_ = true;
    for (int i = 0; i < quiet_cycles; ++i) step();
    quiesce_ = false;
    dut_->rst_n = 0;
    in_reset_ = true;
    drop_pending();
    for (int i = 0; i < reset_cycles; ++i) step();
    dut_->rst_n = 1;
    in_reset_ = false;
  }

  int wait_init() {
    int cycles = 0;
    while (!dut_->init_done && cycles < 3 * tcm::kRows) {
      step();
      ++cycles;
    }
    if (!dut_->init_done) fail("initialization did not finish");
    return cycles;
  }

  // storage access through the simulation model of the RAM wrapper
  tcm::Codeword peek(int word) const {
    const auto& cell = (*ram_[word / tcm::kRows])[word % tcm::kRows];
    tcm::Codeword result;
    result.data = (static_cast<uint64_t>(cell[1]) << 32) | cell[0];
    result.check = static_cast<uint8_t>(cell[2] & 0xff);
    return result;
  }

  void poke(int word, const tcm::Codeword& value) {
    auto& cell = (*ram_[word / tcm::kRows])[word % tcm::kRows];
    cell[0] = static_cast<uint32_t>(value.data);
    cell[1] = static_cast<uint32_t>(value.data >> 32);
    cell[2] = value.check;
  }

  void poke_both(int word, const tcm::Codeword& value) {
    poke(word, value);
    memory_.raw(word) = value;
  }

  int compare_storage(const char* when) {
    int mismatches = 0;
    for (int w = 0; w < tcm::kWords; ++w) {
      if (peek(w) != memory_.raw(w)) {
        if (mismatches < 5) {
          fail("%s: word %d holds %016llx/%02x, model %016llx/%02x", when, w,
               static_cast<unsigned long long>(peek(w).data), peek(w).check,
               static_cast<unsigned long long>(memory_.raw(w).data), memory_.raw(w).check);
        }
        ++mismatches;
      }
    }
    return mismatches;
  }

  // traffic
  void set_traffic(const Traffic& traffic) { traffic_ = traffic; }
  void set_scrub(bool enable, uint32_t interval) {
    dut_->scrub_en = enable;
    dut_->scrub_interval = interval;
  }
  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }
  void drain() {
    Traffic quiet;
    quiet.undo_ready = 1.0;
    const Traffic saved = traffic_;
    traffic_ = quiet;
    int guard = 0;
    while ((data_.valid || fetch_.valid || win_.valid || unwind_.valid || !pending_.empty()) && guard < 1000) {
      step();
      ++guard;
    }
    step();
    step();
    traffic_ = saved;
  }

  // directed requests, presented in the next cycle and held until accepted
  void load(int word, int size = 3) { present_data(word, size, false, tcm::kAmoNone, 0); }
  void store(int word, int size, int offset, uint64_t value) {
    present_data(word, size, true, tcm::kAmoNone, value, offset);
  }
  void amo(int word, int size, int op, uint64_t value) { present_data(word, size, true, op, value); }
  void fetch(int word) {
    fetch_.valid = true;
    fetch_.word = static_cast<uint16_t>(word);
  }
  void window(bool write, int addr, uint32_t value, int strb, int inject) {
    win_.valid = true;
    win_.write = write;
    win_.addr = static_cast<uint16_t>(addr);
    win_.wdata = value;
    win_.strb = strb;
    win_.inject = inject;
    win_.first = cycle_;
  }
  void unwind(int word, uint64_t value) {
    unwind_.valid = true;
    unwind_.word = static_cast<uint16_t>(word);
    unwind_.data = value;
  }
  void settle() {
    int guard = 0;
    while ((data_.valid || fetch_.valid || win_.valid || unwind_.valid) && guard < 1000) {
      step();
      ++guard;
    }
    step();
    step();
    step();
  }

  // counters
  std::map<std::string, uint64_t> cover;
  uint64_t max_win_wait = 0;
  uint64_t scrub_corrections = 0;
  uint64_t scrub_uncorrectable = 0;
  uint64_t uncorrectable_reads = 0;
  bool present_at_release = false;

  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    observe();
    accept();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    next_requests();
  }

 private:
  void idle_inputs() {
    dut_->clk = 0;
    dut_->por_rst_n = 1;
    dut_->rst_n = 1;
    dut_->quiesce = 0;
    dut_->fetch_req_valid = 0;
    dut_->data_req_valid = 0;
    dut_->win_req_valid = 0;
    dut_->unwind_valid = 0;
    dut_->undo_ready = 1;
    dut_->scrub_en = 0;
    dut_->scrub_interval = 0;
  }

  void present_data(int word, int size, bool write, int op, uint64_t value, int offset = 0) {
    data_.valid = true;
    data_.size = size;
    data_.write = write;
    data_.amo = op;
    data_.wdata = value;
    const int align = 1 << size;
    data_.addr = static_cast<uint16_t>(word * 8 + (offset & ~(align - 1) & 7));
    data_.first = cycle_;
  }

  void drive() {
    dut_->quiesce = quiesce_;
    dut_->data_req_valid = data_.valid;
    dut_->data_req_addr = data_.addr;
    dut_->data_req_size = data_.size;
    dut_->data_req_write = data_.write;
    dut_->data_req_amo = data_.amo;
    dut_->data_req_wdata = data_.wdata;
    dut_->fetch_req_valid = TB_TCM_ID == 0 && fetch_.valid;
    dut_->fetch_req_addr = fetch_.word;
    dut_->win_req_valid = win_.valid;
    dut_->win_req_write = win_.write;
    dut_->win_req_addr = win_.addr;
    dut_->win_req_wdata = win_.wdata;
    dut_->win_req_strb = win_.strb;
    dut_->win_req_inject = win_.inject;
    dut_->unwind_valid = unwind_.valid;
    dut_->unwind_addr = unwind_.word;
    dut_->unwind_data = unwind_.data;
    dut_->undo_ready = undo_ready_;
  }

  int random_word() {
    int word;
    if (uniform() < traffic_.hot) {
      word = hot_[rng_() % hot_.size()];
    } else {
      word = static_cast<int>(rng_() % tcm::kWords);
    }
    if (traffic_.bank >= 0) word = traffic_.bank * tcm::kRows + (word % tcm::kRows);
    return word;
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void next_requests() {
    undo_ready_ = uniform() < traffic_.undo_ready;
    if (!data_.valid && uniform() < traffic_.data) {
      const double kind = uniform();
      const int word = random_word();
      if (kind < 0.45) {
        present_data(word, static_cast<int>(rng_() % 4), false, tcm::kAmoNone, 0, static_cast<int>(rng_() % 8));
      } else if (kind < 0.85) {
        present_data(word, static_cast<int>(rng_() % 4), true, tcm::kAmoNone, rng_(), static_cast<int>(rng_() % 8));
      } else {
        const int op = 1 + static_cast<int>(rng_() % 9);
        present_data(word, (rng_() & 1) ? 3 : 2, (rng_() & 1) != 0, op, rng_(), static_cast<int>(rng_() % 8));
      }
    }
    if (!fetch_.valid && TB_TCM_ID == 0 && uniform() < traffic_.fetch) fetch(random_word());
    if (!win_.valid && uniform() < traffic_.win) {
      const bool write = uniform() < traffic_.win_write;
      int inject = 0;
      if (write && uniform() < traffic_.inject) inject = (rng_() % 4 == 0) ? 2 : 1;
      window(write, random_word() * 2 + static_cast<int>(rng_() & 1), static_cast<uint32_t>(rng_()),
             static_cast<int>(rng_() % 16), inject);
    }
    if (!unwind_.valid && uniform() < traffic_.unwind) unwind(random_word(), rng_());
  }

  void drop_pending() {
    // unwind writes happen in their accept cycle, everything else in flight is lost
    for (const Batch& batch : pending_)
      if (batch.unwind) memory_.write(batch.unwind_req.word, batch.unwind_req.data);
    pending_.clear();
    last_rmw_.clear();
  }

  void accept() {
    const bool data_ready = dut_->data_req_ready;
    const bool fetch_ready = dut_->fetch_req_ready;
    const bool win_ready = dut_->win_req_ready;
    const bool unwind_ready = dut_->unwind_ready;
    if ((in_reset_ || !dut_->init_done || quiesce_) && (data_ready || fetch_ready || win_ready || unwind_ready))
      fail("a port is ready in reset, before initialization or while quiescing");

    // fixed priority: data over fetch over a window request not yet promoted
    const bool data_eligible = data_.valid && (!data_.rmw() || undo_ready_);
    const int data_bank = data_.addr >> 14;
    if (data_eligible && TB_TCM_ID == 0 && fetch_.valid && fetch_ready && (fetch_.word >> 11) == data_bank)
      fail("fetch accepted over a data request to bank %d", data_bank);
    if (data_eligible && win_.valid && win_ready && (win_.addr >> 12) == data_bank && cycle_ - win_.first < 15)
      fail("window accepted over a data request after %llu cycles", static_cast<unsigned long long>(cycle_ - win_.first));

    Batch batch;
    batch.cycle = cycle_;
    if (data_.valid && data_ready) {
      if (data_.rmw() && !undo_ready_) fail("store accepted while undo_ready is low");
      batch.data = true;
      batch.data_req = data_;
      const int word = data_.addr >> 3;
      count_data(word);
      if (data_.rmw()) last_rmw_[word] = cycle_;
      data_.valid = false;
    } else if (data_.valid && data_.rmw() && !undo_ready_) {
      ++cover["store held by undo_ready"];
    }
    if (data_.valid && fetch_.valid && TB_TCM_ID == 0 && (data_.addr >> 14) == (fetch_.word >> 11))
      ++cover["fetch and data on one bank"];
    if (TB_TCM_ID == 0 && fetch_.valid && fetch_ready) {
      batch.fetch = true;
      batch.fetch_req = fetch_;
      fetch_.valid = false;
    }
    if (win_.valid && win_ready) {
      batch.win = true;
      batch.win_req = win_;
      max_win_wait = std::max<uint64_t>(max_win_wait, cycle_ - win_.first);
      ++cover[win_.write ? (win_.strb == 0xf ? "window full write" : "window partial write") : "window read"];
      win_.valid = false;
    }
    if (unwind_.valid && unwind_ready) {
      batch.unwind = true;
      batch.unwind_req = unwind_;
      ++cover["unwind"];
      unwind_.valid = false;
    }
    if (batch.data || batch.fetch || batch.win || batch.unwind) pending_.push_back(batch);
    if (present_at_release && (batch.data || batch.fetch || batch.win || batch.unwind)) {
      ++cover["access after reset"];
      present_at_release = false;
    }
  }

  void count_data(int word) {
    static const char* kSize[4] = {"b", "h", "w", "d"};
    if (data_.amo != tcm::kAmoNone) {
      ++cover["amo op " + std::to_string(data_.amo) + " " + kSize[data_.size]];
    } else if (data_.write) {
      ++cover[std::string("store ") + kSize[data_.size]];
    } else {
      ++cover[std::string("load ") + kSize[data_.size]];
      const auto last = last_rmw_.find(word);
      if (last != last_rmw_.end()) {
        const uint64_t presented = data_.first - last->second;
        const uint64_t accepted = cycle_ - last->second;
        if (presented >= 1 && presented <= 4) ++cover["load presented " + std::to_string(presented) + " after store"];
        if (accepted >= 1 && accepted <= 4) ++cover["load accepted " + std::to_string(accepted) + " after store"];
      }
    }
  }

  // the model runs each batch two cycles after its acceptance, when its
  // responses, undo entry and reports are due
  void observe() {
    const uint32_t corr_seen = dut_->err_corr;
    const uint32_t uncorr_seen = dut_->err_uncorr;
    if (in_reset_) {
      // the outputs settle at the first clock edge after construction
      if (cycle_ > 0 && (dut_->data_rsp_valid || dut_->fetch_rsp_valid || dut_->win_rsp_valid || dut_->undo_valid ||
          corr_seen || uncorr_seen))
        fail("output valid in reset: %d %d %d %d %02x %02x", dut_->data_rsp_valid, dut_->fetch_rsp_valid,
             dut_->win_rsp_valid, dut_->undo_valid, corr_seen, uncorr_seen);
      return;
    }

    uint32_t corr = 0;
    uint32_t uncorr = 0;
    int addr[tcm::kSources] = {0, 0, 0, 0, 0};
    bool data_rsp = false;
    uint64_t data_rdata = 0;
    bool data_err = false;
    bool fetch_rsp = false;
    uint64_t fetch_data = 0;
    bool fetch_err = false;
    bool win_rsp = false;
    uint32_t win_rdata = 0;
    bool win_err = false;
    bool undo = false;
    int undo_word = 0;
    uint64_t undo_data = 0;

    // scrubber results come from the design itself and are checked against the model
    const int scrub_word = dut_->rootp->cw_tcm__DOT__u_scrub__DOT__scrub_word_s2;
    if ((corr_seen | uncorr_seen) & (1u << tcm::kSrcScrub)) {
      const auto word = memory_.read(scrub_word);
      if ((corr_seen >> tcm::kSrcScrub) & 1) {
        if (!word.single) fail("scrubber corrected word %d, which the model holds without a single error", scrub_word);
        memory_.write(scrub_word, word.data);
        ++scrub_corrections;
      } else {
        if (!word.dbl) fail("scrubber reported word %d uncorrectable, the model disagrees", scrub_word);
        ++scrub_uncorrectable;
      }
      addr[tcm::kSrcScrub] = scrub_word;
      corr |= corr_seen & (1u << tcm::kSrcScrub);
      uncorr |= uncorr_seen & (1u << tcm::kSrcScrub);
    }

    while (!pending_.empty() && pending_.front().cycle + 2 <= cycle_) {
      const Batch batch = pending_.front();
      pending_.pop_front();
      if (batch.cycle + 2 != cycle_) {
        fail("batch from cycle %llu missed", static_cast<unsigned long long>(batch.cycle));
        continue;
      }
      if (batch.unwind) memory_.write(batch.unwind_req.word, batch.unwind_req.data);
      if (batch.fetch) {
        const int word = batch.fetch_req.word;
        const auto read = memory_.read(word);
        fetch_rsp = true;
        fetch_data = read.data;
        fetch_err = read.dbl;
        note(read, tcm::kSrcFetch, word, corr, uncorr, addr);
      }
      if (batch.data) {
        const DataReq& req = batch.data_req;
        const int word = req.addr >> 3;
        const int offset = req.addr & 7;
        const auto read = memory_.read(word);
        const bool returns = !req.write || req.amo != tcm::kAmoNone;
        if (returns) {
          data_rsp = true;
          data_rdata = read.data;
          data_err = read.dbl;
        }
        note(read, req.rmw() ? tcm::kSrcMerge : tcm::kSrcData, word, corr, uncorr, addr);
        if (req.rmw() && !read.dbl) {
          uint64_t value;
          if (req.amo != tcm::kAmoNone) {
            value = tcm::amo_apply(req.amo, req.size, offset, read.data, req.wdata);
          } else {
            const uint64_t mask = tcm::byte_mask(req.size, offset);
            value = (read.data & ~mask) | ((req.wdata << (8 * offset)) & mask);
          }
          memory_.write(word, value);
          undo = true;
          undo_word = word;
          undo_data = read.data;
        }
      }
      if (batch.win) {
        const WinReq& req = batch.win_req;
        const int word = req.addr >> 1;
        const int shift = (req.addr & 1) * 32;
        const auto read = memory_.read(word);
        win_rsp = true;
        win_rdata = static_cast<uint32_t>(read.data >> shift);
        win_err = read.dbl;
        note(read, tcm::kSrcWindow, word, corr, uncorr, addr);
        if (req.write && (!read.dbl || req.strb == 0xf)) {
          uint64_t mask = 0;
          for (int b = 0; b < 4; ++b)
            if ((req.strb >> b) & 1) mask |= 0xffull << (8 * b + shift);
          const uint64_t value = (read.data & ~mask) | ((static_cast<uint64_t>(req.wdata) << shift) & mask);
          uint64_t flip = 0;
          if (req.inject & 2) {
            flip = 3ull << shift;
          } else if (req.inject & 1) {
            flip = 1ull << shift;
          }
          memory_.write(word, value, flip);
          if (flip) ++cover[req.inject & 2 ? "inject double" : "inject single"];
        }
      }
    }

    // compare
    if (dut_->data_rsp_valid != data_rsp) fail("data_rsp_valid %d, expected %d", dut_->data_rsp_valid, data_rsp);
    if (data_rsp && (dut_->data_rsp_rdata != data_rdata || dut_->data_rsp_err != data_err))
      fail("data response %016llx err %d, expected %016llx err %d",
           static_cast<unsigned long long>(dut_->data_rsp_rdata), dut_->data_rsp_err,
           static_cast<unsigned long long>(data_rdata), data_err);
    if (dut_->fetch_rsp_valid != fetch_rsp) fail("fetch_rsp_valid %d, expected %d", dut_->fetch_rsp_valid, fetch_rsp);
    if (fetch_rsp && (dut_->fetch_rsp_data != fetch_data || dut_->fetch_rsp_err != fetch_err))
      fail("fetch response %016llx err %d, expected %016llx err %d",
           static_cast<unsigned long long>(dut_->fetch_rsp_data), dut_->fetch_rsp_err,
           static_cast<unsigned long long>(fetch_data), fetch_err);
    if (dut_->win_rsp_valid != win_rsp) fail("win_rsp_valid %d, expected %d", dut_->win_rsp_valid, win_rsp);
    if (win_rsp && (dut_->win_rsp_rdata != win_rdata || dut_->win_rsp_err != win_err))
      fail("window response %08x err %d, expected %08x err %d", dut_->win_rsp_rdata, dut_->win_rsp_err, win_rdata,
           win_err);
    if (dut_->undo_valid != undo) fail("undo_valid %d, expected %d", dut_->undo_valid, undo);
    if (undo && (dut_->undo_addr != undo_word || dut_->undo_data != undo_data))
      fail("undo entry %d %016llx, expected %d %016llx", dut_->undo_addr,
           static_cast<unsigned long long>(dut_->undo_data), undo_word, static_cast<unsigned long long>(undo_data));
    if (corr_seen != corr || uncorr_seen != uncorr)
      fail("reports corrected %02x uncorrectable %02x, expected %02x %02x", corr_seen, uncorr_seen, corr, uncorr);
    if (corr | uncorr) {
      static const int kOrder[4] = {tcm::kSrcFetch, tcm::kSrcData, tcm::kSrcWindow, tcm::kSrcScrub};
      int expected = -1;
      for (int pass = 0; pass < 2 && expected < 0; ++pass) {
        const uint32_t flags = pass == 0 ? uncorr : corr;
        for (int source : kOrder) {
          const uint32_t bits = source == tcm::kSrcData ? (1u << tcm::kSrcData) | (1u << tcm::kSrcMerge) : 1u << source;
          if (flags & bits) {
            expected = addr[source == tcm::kSrcData && (flags & (1u << tcm::kSrcMerge)) ? tcm::kSrcMerge : source];
            break;
          }
        }
      }
      if (dut_->err_addr != expected) fail("err_addr %d, expected %d", dut_->err_addr, expected);
    }
  }

  void note(const tcm::Secded::Decoded& read, int source, int word, uint32_t& corr, uint32_t& uncorr, int* addr) {
    if (read.single) corr |= 1u << source;
    if (read.dbl) {
      uncorr |= 1u << source;
      ++uncorrectable_reads;
    }
    addr[source] = word;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vcw_tcm> dut_;
  std::mt19937_64 rng_;
  Memory memory_;
  uint64_t seed_;
  VlUnpacked<VlWide<3>, tcm::kRows>* ram_[tcm::kBanks];
  std::vector<uint16_t> hot_;
  Traffic traffic_;
  DataReq data_;
  FetchReq fetch_;
  WinReq win_;
  UnwindReq unwind_;
  bool undo_ready_ = true;
  bool quiesce_ = false;
  bool in_reset_ = false;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::deque<Batch> pending_;
  std::map<int, uint64_t> last_rmw_;
};

Traffic busy_traffic() {
  Traffic traffic;
  traffic.data = 0.75;
  traffic.fetch = 0.6;
  traffic.win = 0.1;
  traffic.unwind = 0.03;
  traffic.undo_ready = 0.8;
  return traffic;
}

int require(Bench& bench, const std::string& name, uint64_t minimum = 1) {
  const uint64_t count = bench.cover.count(name) ? bench.cover[name] : 0;
  if (count < minimum) {
    std::printf("ERROR coverage: %s hit %llu times\n", name.c_str(), static_cast<unsigned long long>(count));
    return 1;
  }
  return 0;
}

// tests

int test_random(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  bench.set_scrub(true, 7);
  Traffic traffic = busy_traffic();
  traffic.inject = 0.2;
  bench.set_traffic(traffic);
  bench.run(60000);
  bench.drain();
  int failures = bench.compare_storage("after random traffic");
  static const char* kSize[4] = {"b", "h", "w", "d"};
  for (int size = 0; size < 4; ++size) {
    failures += require(bench, std::string("load ") + kSize[size]);
    failures += require(bench, std::string("store ") + kSize[size]);
  }
  for (int op = 1; op <= 9; ++op)
    for (int size = 2; size < 4; ++size) failures += require(bench, "amo op " + std::to_string(op) + " " + kSize[size]);
  for (int distance = 1; distance <= 4; ++distance)
    failures += require(bench, "load presented " + std::to_string(distance) + " after store");
  failures += require(bench, "load accepted 1 after store");
  failures += require(bench, "load accepted 3 after store");
  failures += require(bench, "load accepted 4 after store");
  if (TB_TCM_ID == 0) failures += require(bench, "fetch and data on one bank", 100);
  failures += require(bench, "store held by undo_ready", 100);
  failures += require(bench, "window read");
  failures += require(bench, "window partial write");
  failures += require(bench, "window full write");
  failures += require(bench, "inject single");
  failures += require(bench, "inject double");
  failures += require(bench, "unwind", 100);
  if (bench.scrub_corrections == 0) {
    std::printf("ERROR the scrubber corrected nothing\n");
    ++failures;
  }
  std::printf("random: %llu cycles, max window wait %llu, scrub corrections %llu, uncorrectable reads %llu\n",
              static_cast<unsigned long long>(bench.cycle()), static_cast<unsigned long long>(bench.max_win_wait),
              static_cast<unsigned long long>(bench.scrub_corrections),
              static_cast<unsigned long long>(bench.uncorrectable_reads));
  return failures;
}

int test_init(Bench& bench) {
  // storage starts from random contents, and requests wait from the first cycle after the reset
  bench.por();
  bench.load(123);
  bench.window(false, 2 * 4567 + 1, 0, 0, 0);
  const int cycles = bench.wait_init();
  int failures = 0;
  if (cycles != kInitCycles) {
    std::printf("ERROR initialization took %d cycles, expected %d\n", cycles, kInitCycles);
    ++failures;
  }
  bench.model().clear_all();
  failures += bench.compare_storage("after initialization");
  bench.settle();

  // partial window writes, then reads from every port, with no error anywhere
  std::mt19937_64 rng(bench.seed() * 1000 + 11);
  for (int i = 0; i < 300; ++i) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    bench.window(true, word * 2 + static_cast<int>(rng() & 1), static_cast<uint32_t>(rng()),
                 1 + static_cast<int>(rng() % 14), 0);
    bench.settle();
    bench.load(word);
    if (TB_TCM_ID == 0) bench.fetch(word);
    bench.settle();
    bench.window(false, word * 2 + static_cast<int>(rng() & 1), 0, 0, 0);
    bench.settle();
  }
  if (bench.uncorrectable_reads) ++failures;
  failures += bench.compare_storage("after partial writes");
  std::printf("init: %d cycles\n", cycles);
  return failures;
}

int test_init_reset(Bench& bench) {
  int failures = 0;
  std::mt19937_64 rng(bench.seed() * 1000 + 5);
  for (int pulse = 0; pulse < 3; ++pulse) {
    // every sweep starts from scrambled storage
    for (int word = 0; word < tcm::kWords; ++word) {
      tcm::Codeword value;
      value.data = rng();
      value.check = static_cast<uint8_t>(rng());
      bench.poke(word, value);
    }
    bench.por();
    const int before = 1 + static_cast<int>(rng() % (tcm::kRows - 2));
    bench.run(before);
    bench.functional_reset(1 + pulse, 1 + pulse);

    // a request waits from the first cycle after the reset
    bench.load(static_cast<int>(rng() % tcm::kWords));
    const int cycles = bench.wait_init();
    if (cycles != kInitCycles) {
      std::printf("ERROR sweep after a reset at row %d took %d cycles, expected %d\n", before, cycles, kInitCycles);
      ++failures;
    }
    bench.model().clear_all();
    failures += bench.compare_storage("after a sweep cut by a reset");
    bench.settle();
  }
  if (bench.uncorrectable_reads) ++failures;
  return failures;
}

int test_reset_traffic(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  bench.set_scrub(true, 3);
  bench.set_traffic(busy_traffic());
  std::mt19937_64 rng(bench.seed() * 1000 + 23);
  int failures = 0;
  for (int round = 0; round < 40; ++round) {
    bench.run(200 + static_cast<int>(rng() % 800));
    bench.functional_reset(1 + static_cast<int>(rng() % 3), 1 + static_cast<int>(rng() % 4));
    failures += bench.compare_storage("after a functional reset") != 0;
    bench.present_at_release = true;
  }
  bench.drain();
  failures += bench.compare_storage("at the end");
  failures += require(bench, "access after reset", 30);
  return failures;
}

int test_ecc(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  int failures = 0;
  std::mt19937_64 rng(bench.seed() * 1000 + 31);
  const uint64_t start_uncorrectable = bench.uncorrectable_reads;

  // single flips through the window, read back on every port
  for (int i = 0; i < 50; ++i) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    bench.window(true, word * 2 + static_cast<int>(rng() & 1), static_cast<uint32_t>(rng()), 0xf, 1);
    bench.settle();
    bench.load(word);
    if (TB_TCM_ID == 0) bench.fetch(word ^ 1);
    bench.settle();
    bench.window(false, word * 2, 0, 0, 0);
    bench.settle();
    bench.store(word, 0, 3, rng());
    bench.settle();
  }

  // double flips: loads and AMOs return an error, stores are dropped, a full window write repairs
  for (int i = 0; i < 50; ++i) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    const int half = static_cast<int>(rng() & 1);
    bench.window(true, word * 2 + half, static_cast<uint32_t>(rng()), 0xf, 2);
    bench.settle();
    bench.load(word);
    bench.settle();
    bench.store(word, 2, 4, rng());
    bench.settle();
    bench.amo(word, 3, tcm::kAmoAdd, 1);
    bench.settle();
    bench.window(true, word * 2 + half, static_cast<uint32_t>(rng()), 0x3, 0);
    bench.settle();
    bench.window(true, word * 2 + half, static_cast<uint32_t>(rng()), 0xf, 0);
    bench.settle();
    bench.load(word);
    bench.settle();
  }
  if (bench.uncorrectable_reads - start_uncorrectable < 250) {
    std::printf("ERROR only %llu uncorrectable reads\n",
                static_cast<unsigned long long>(bench.uncorrectable_reads - start_uncorrectable));
    ++failures;
  }

  // scrubber: flips placed straight into the storage in every bank
  std::vector<int> flipped;
  for (int i = 0; i < 40; ++i) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    tcm::Codeword value = bench.model().raw(word);
    if (bench.model().read(word).single || bench.model().read(word).dbl) continue;
    if (i % 8 == 7) {
      value.data ^= 3ull << (rng() % 62);
    } else if (i % 8 == 6) {
      value.check ^= 1 << (rng() % 8);
    } else {
      value.data ^= 1ull << (rng() % 64);
    }
    bench.poke_both(word, value);
    flipped.push_back(word);
  }
  const uint64_t corrections = bench.scrub_corrections;
  bench.set_scrub(true, 1);
  bench.run(2 * tcm::kWords + 100);
  bench.set_scrub(false, 0);
  bench.run(4);
  int left = 0;
  for (int word : flipped)
    if (bench.model().read(word).single) ++left;
  if (left) {
    std::printf("ERROR %d single flips left after a full scrub pass\n", left);
    ++failures;
  }
  if (bench.scrub_corrections == corrections || bench.scrub_uncorrectable == 0) {
    std::printf("ERROR scrubber corrected %llu and found %llu uncorrectable\n",
                static_cast<unsigned long long>(bench.scrub_corrections - corrections),
                static_cast<unsigned long long>(bench.scrub_uncorrectable));
    ++failures;
  }
  failures += bench.compare_storage("after ecc test");
  return failures;
}

// every single and double flip of a few codewords, read through every port
int test_code(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  std::mt19937_64 rng(bench.seed() * 1000 + 71);
  int failures = 0;
  constexpr int kCodeBits = 72;
  const auto flip = [](tcm::Codeword& value, int bit) {
    if (bit < 64) {
      value.data ^= 1ull << bit;
    } else {
      value.check ^= static_cast<uint8_t>(1u << (bit - 64));
    }
  };
  for (int sample = 0; sample < 4; ++sample) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    bench.store(word, 3, 0, rng());
    bench.settle();
    const tcm::Codeword clean = bench.peek(word);
    for (int first = 0; first < kCodeBits; ++first) {
      for (int second = first; second < kCodeBits; ++second) {
        tcm::Codeword value = clean;
        flip(value, first);
        if (second != first) flip(value, second);
        bench.poke_both(word, value);
        const auto expected = bench.model().read(word);
        if (first == second ? !(expected.single && expected.data == clean.data) : !expected.dbl) {
          std::printf("ERROR the model code misses flips %d and %d\n", first, second);
          ++failures;
        }
        switch ((first + second + sample) % 3) {
          case 0: bench.load(word); break;
          case 1:
            if (TB_TCM_ID == 0) {
              bench.fetch(word);
            } else {
              bench.load(word);
            }
            break;
          default: bench.window(false, word * 2 + (second & 1), 0, 0, 0); break;
        }
        bench.settle();
      }
    }
    bench.poke_both(word, clean);
  }
  std::printf("code: %llu uncorrectable reads\n", static_cast<unsigned long long>(bench.uncorrectable_reads));
  return failures + bench.compare_storage("after code test");
}

int test_wrong_address(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  std::mt19937_64 rng(bench.seed() * 1000 + 41);
  int failures = 0;
  int detected = 0;
  int pairs = 0;
  for (int i = 0; i < 200; ++i) {
    const int first = static_cast<int>(rng() % tcm::kWords);
    // one, two or three address bits apart
    int second = first;
    const int distance = 1 + i % 3;
    while (__builtin_popcount(second ^ first) != distance) second = first ^ static_cast<int>(rng() % tcm::kWords);
    bench.store(first, 3, 0, rng());
    bench.settle();
    bench.store(second, 3, 0, rng());
    bench.settle();
    const tcm::Codeword a = bench.peek(first);
    const tcm::Codeword b = bench.peek(second);
    bench.poke_both(first, b);
    bench.poke_both(second, a);
    const uint64_t before = bench.uncorrectable_reads;
    bench.load(first);
    bench.settle();
    bench.load(second);
    bench.settle();
    ++pairs;
    if (bench.uncorrectable_reads - before == 2) ++detected;
    // put valid words back
    bench.unwind(first, 0);
    bench.settle();
    bench.unwind(second, 0);
    bench.settle();
  }
  if (detected != pairs) {
    std::printf("ERROR %d of %d swapped pairs detected\n", detected, pairs);
    ++failures;
  }
  std::printf("wrong address: %d of %d swaps detected as uncorrectable\n", detected, pairs);
  return failures;
}

// a write followed closely by an unwind write, a load or another write to the same word
int test_order(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  std::mt19937_64 rng(bench.seed() * 1000 + 61);
  for (int i = 0; i < 400; ++i) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    const int gap = static_cast<int>(rng() % 4);
    const int first = static_cast<int>(rng() % 3);
    if (first == 0) {
      bench.store(word, static_cast<int>(rng() % 4), static_cast<int>(rng() % 8), rng());
    } else if (first == 1) {
      bench.amo(word, 3, 1 + static_cast<int>(rng() % 9), rng());
    } else {
      bench.window(true, word * 2 + static_cast<int>(rng() & 1), static_cast<uint32_t>(rng()),
                   static_cast<int>(rng() % 16), 0);
    }
    bench.run(gap);
    switch (rng() % 4) {
      case 0: bench.unwind(word, rng()); break;
      case 1: bench.load(word); break;
      case 2: bench.store(word, static_cast<int>(rng() % 4), static_cast<int>(rng() % 8), rng()); break;
      default: bench.window(false, word * 2, 0, 0, 0); break;
    }
    bench.settle();
    bench.load(word);
    bench.settle();
  }
  return bench.compare_storage("after ordering test");
}

int test_starve(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  Traffic traffic;
  traffic.data = 1.0;
  traffic.fetch = 1.0;
  traffic.win = 0.3;
  traffic.win_write = 0.0;
  traffic.hot = 0.0;
  traffic.bank = 2;
  bench.set_traffic(traffic);
  // single flips in the hammered bank must still be scrubbed
  std::mt19937_64 rng(bench.seed() * 1000 + 53);
  std::vector<int> flipped;
  for (int i = 0; i < 8; ++i) {
    const int word = 2 * tcm::kRows + static_cast<int>(rng() % tcm::kRows);
    tcm::Codeword value = bench.model().raw(word);
    value.data ^= 1ull << (rng() % 64);
    bench.poke_both(word, value);
    flipped.push_back(word);
  }
  bench.set_scrub(true, 1);
  int left = static_cast<int>(flipped.size());
  for (int chunk = 0; chunk < 100 && left; ++chunk) {
    bench.run(1000);
    left = 0;
    for (int word : flipped)
      if (bench.model().read(word).single) ++left;
  }
  bench.drain();
  int failures = 0;
  if (bench.max_win_wait > kWaitBound) {
    std::printf("ERROR window waited %llu cycles\n", static_cast<unsigned long long>(bench.max_win_wait));
    ++failures;
  }
  if (left) {
    std::printf("ERROR %d flips left in the hammered bank\n", left);
    ++failures;
  }
  failures += bench.compare_storage("after starvation test");
  std::printf("starve: max window wait %llu cycles, scrub done after %llu cycles\n",
              static_cast<unsigned long long>(bench.max_win_wait), static_cast<unsigned long long>(bench.cycle()));
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "--test=", 7)) test = argv[i] + 7;
    if (!std::strncmp(argv[i], "--seed=", 7)) seed = std::strtoull(argv[i] + 7, nullptr, 0);
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  int failures;
  {
    Bench bench(context.get(), seed);
    static const std::map<std::string, std::function<int(Bench&)>> kTests = {
        {"random", test_random},         {"order", test_order},         {"init", test_init},   {"init_reset", test_init_reset},
        {"reset_traffic", test_reset_traffic}, {"ecc", test_ecc},     {"wrong_address", test_wrong_address}, {"code", test_code},
        {"starve", test_starve}};
    const auto found = kTests.find(test);
    if (found == kTests.end()) {
      std::printf("ERROR unknown test %s\n", test.c_str());
      return 2;
    }
    failures = found->second(bench) + bench.errors();
  }
  std::printf("%s tcm%d %s seed %llu: %s\n", test.c_str(), TB_TCM_ID, TB_TCM_ID ? "dtcm" : "itcm",
              static_cast<unsigned long long>(seed), failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
