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
constexpr int kPorts = 2;
constexpr int kWaitBound = 15 + 3;

struct DataReq {
  bool valid = false;
  uint16_t addr = 0;
  int size = 0;
  bool write = false;
  int amo = 0;
  uint64_t wdata = 0;
  uint64_t first = 0;
  bool refused = false;
  bool rmw() const { return write || amo != tcm::kAmoNone; }
};

struct FetchReq {
  bool valid = false;
  uint16_t word = 0;
  uint64_t first = 0;
  bool refused = false;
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
  bool data[kPorts] = {false, false};
  bool fetch[kPorts] = {false, false};
  bool win = false;
  bool unwind = false;
  DataReq data_req[kPorts];
  FetchReq fetch_req[kPorts];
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
  // port group 1, and the share of requests sent to the other core's half
  double data1 = 0.0;
  double fetch1 = 0.0;
  double cross = 0.0;
};

// report slots in the order the error address follows
enum Slot { kSlotFetch0, kSlotFetch1, kSlotData0, kSlotData1, kSlotWindow, kSlotScrub, kSlots };

struct Reports {
  uint32_t corr = 0;
  uint32_t uncorr = 0;
  bool slot_corr[kSlots] = {};
  bool slot_uncorr[kSlots] = {};
  int slot_addr[kSlots] = {};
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
    release_cycle = cycle_ + 1;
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
    // the ports open at the second edge after the release
    release_cycle = cycle_ + 1;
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
    while ((busy_ports() || win_.valid || unwind_.valid || !pending_.empty()) && guard < 1000) {
      step();
      ++guard;
    }
    step();
    step();
    traffic_ = saved;
  }

  // directed requests, presented in the next cycle and held until accepted
  void load(int word, int size = 3, int port = 0) { present_data(port, word, size, false, tcm::kAmoNone, 0); }
  void store(int word, int size, int offset, uint64_t value, int port = 0) {
    present_data(port, word, size, true, tcm::kAmoNone, value, offset);
  }
  void amo(int word, int size, int op, uint64_t value, int port = 0) {
    present_data(port, word, size, true, op, value);
  }
  void fetch(int word, int port = 0) {
    fetch_[port].valid = true;
    fetch_[port].word = static_cast<uint16_t>(word);
    fetch_[port].first = cycle_;
  }

  // split mode input, changed only in reset by the tests
  void set_split(bool split) { split_ = split; }
  bool split() const { return split_; }

  // a port reaches its own half in split mode, port 0 everything in lockstep
  bool owns(int port, int word) const { return split_ ? ((word >> 12) & 1) == port : port == 0; }

  // requesters that are reset with the tcm
  void clear_requests() {
    for (int port = 0; port < kPorts; ++port) {
      data_[port].valid = false;
      fetch_[port].valid = false;
    }
    win_.valid = false;
    unwind_.valid = false;
  }

  // requests that a test still waits for
  bool data_pending(int port) const { return data_[port].valid; }
  bool fetch_pending(int port) const { return fetch_[port].valid; }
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
    while ((busy_ports() || win_.valid || unwind_.valid) && guard < 1000) {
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
  uint64_t refused_responses = 0;
  bool present_at_release = false;
  // first cycle in which the ports may take a request after a reset
  uint64_t release_cycle = 0;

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
  bool busy_ports() const {
    return data_[0].valid || data_[1].valid || fetch_[0].valid || fetch_[1].valid;
  }

  void idle_inputs() {
    dut_->clk = 0;
    dut_->por_rst_n = 1;
    dut_->rst_n = 1;
    dut_->quiesce = 0;
    dut_->cfg_split = 0;
    dut_->fetch_req_valid = 0;
    dut_->fetch1_req_valid = 0;
    dut_->data_req_valid = 0;
    dut_->data1_req_valid = 0;
    dut_->win_req_valid = 0;
    dut_->unwind_valid = 0;
    dut_->undo_ready = 1;
    dut_->scrub_en = 0;
    dut_->scrub_interval = 0;
  }

  void present_data(int port, int word, int size, bool write, int op, uint64_t value, int offset = 0) {
    DataReq& req = data_[port];
    req.valid = true;
    req.size = size;
    req.write = write;
    req.amo = op;
    req.wdata = value;
    const int align = 1 << size;
    req.addr = static_cast<uint16_t>(word * 8 + (offset & ~(align - 1) & 7));
    req.first = cycle_;
  }

  void drive() {
    dut_->quiesce = quiesce_;
    dut_->cfg_split = split_;
    dut_->data_req_valid = data_[0].valid;
    dut_->data_req_addr = data_[0].addr;
    dut_->data_req_size = data_[0].size;
    dut_->data_req_write = data_[0].write;
    dut_->data_req_amo = data_[0].amo;
    dut_->data_req_wdata = data_[0].wdata;
    dut_->data1_req_valid = data_[1].valid;
    dut_->data1_req_addr = data_[1].addr;
    dut_->data1_req_size = data_[1].size;
    dut_->data1_req_write = data_[1].write;
    dut_->data1_req_amo = data_[1].amo;
    dut_->data1_req_wdata = data_[1].wdata;
    dut_->fetch_req_valid = TB_TCM_ID == 0 && fetch_[0].valid;
    dut_->fetch_req_addr = fetch_[0].word;
    dut_->fetch1_req_valid = TB_TCM_ID == 0 && fetch_[1].valid;
    dut_->fetch1_req_addr = fetch_[1].word;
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

  // in split mode a port mostly stays in its own half
  int random_word(int port) {
    const int word = random_word();
    if (!split_ || traffic_.bank >= 0) return word;
    const int half = uniform() < traffic_.cross ? 1 - port : port;
    return (word & ~(1 << 12)) | (half << 12);
  }

  void random_data(int port) {
    const double kind = uniform();
    const int word = random_word(port);
    if (kind < 0.45) {
      present_data(port, word, static_cast<int>(rng_() % 4), false, tcm::kAmoNone, 0, static_cast<int>(rng_() % 8));
    } else if (kind < 0.85) {
      present_data(port, word, static_cast<int>(rng_() % 4), true, tcm::kAmoNone, rng_(), static_cast<int>(rng_() % 8));
    } else {
      const int op = 1 + static_cast<int>(rng_() % 9);
      present_data(port, word, (rng_() & 1) ? 3 : 2, (rng_() & 1) != 0, op, rng_(), static_cast<int>(rng_() % 8));
    }
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void next_requests() {
    undo_ready_ = uniform() < traffic_.undo_ready;
    if (!data_[0].valid && uniform() < traffic_.data) random_data(0);
    if (!fetch_[0].valid && TB_TCM_ID == 0 && uniform() < traffic_.fetch) fetch(random_word(0), 0);
    if (traffic_.data1 > 0.0 && !data_[1].valid && uniform() < traffic_.data1) random_data(1);
    if (traffic_.fetch1 > 0.0 && !fetch_[1].valid && TB_TCM_ID == 0 && uniform() < traffic_.fetch1)
      fetch(random_word(1), 1);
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
    const bool data_ready[kPorts] = {bool(dut_->data_req_ready), bool(dut_->data1_req_ready)};
    const bool fetch_ready[kPorts] = {bool(dut_->fetch_req_ready), bool(dut_->fetch1_req_ready)};
    const bool win_ready = dut_->win_req_ready;
    const bool unwind_ready = dut_->unwind_ready;
    const bool closed = in_reset_ || !dut_->init_done || quiesce_ || cycle_ < release_cycle;
    if (closed && (data_ready[0] || data_ready[1] || fetch_ready[0] || fetch_ready[1] || win_ready || unwind_ready))
      fail("a port is ready in reset, before initialization or while quiescing");

    // a request outside its port's half is taken at once, without a bank
    for (int port = 0; port < kPorts; ++port) {
      const bool fetch_used = TB_TCM_ID == 0;
      if (!closed && data_[port].valid && !owns(port, data_[port].addr >> 3) && !data_ready[port])
        fail("refused data request on port %d not taken at once", port);
      if (!closed && fetch_used && fetch_[port].valid && !owns(port, fetch_[port].word) && !fetch_ready[port])
        fail("refused fetch on port %d not taken at once", port);
    }

    // fixed priority: data over fetch over a window request not yet promoted, per bank
    int data_bank[kPorts] = {-1, -1};
    for (int port = 0; port < kPorts; ++port) {
      const DataReq& req = data_[port];
      const bool eligible = req.valid && owns(port, req.addr >> 3) && (port == 1 || !req.rmw() || undo_ready_);
      if (eligible) data_bank[port] = req.addr >> 14;
    }
    for (int port = 0; port < kPorts; ++port) {
      const FetchReq& req = fetch_[port];
      if (TB_TCM_ID != 0 || !req.valid || !fetch_ready[port] || !owns(port, req.word)) continue;
      for (int other = 0; other < kPorts; ++other)
        if (data_bank[other] == (req.word >> 11)) fail("fetch %d accepted over a data request to bank %d", port, data_bank[other]);
    }
    for (int port = 0; port < kPorts; ++port) {
      if (data_bank[port] >= 0 && win_.valid && win_ready && (win_.addr >> 12) == data_bank[port] && cycle_ - win_.first < 15)
        fail("window accepted over a data request after %llu cycles",
             static_cast<unsigned long long>(cycle_ - win_.first));
    }

    Batch batch;
    batch.cycle = cycle_;
    for (int port = 0; port < kPorts; ++port) {
      DataReq& req = data_[port];
      if (req.valid && data_ready[port]) {
        req.refused = !owns(port, req.addr >> 3);
        if (port == 0 && req.rmw() && !req.refused && !undo_ready_) fail("store accepted while undo_ready is low");
        batch.data[port] = true;
        batch.data_req[port] = req;
        const int word = req.addr >> 3;
        if (req.refused) {
          ++cover["refused data port " + std::to_string(port)];
        } else {
          count_data(req, word);
          if (req.rmw()) last_rmw_[word] = cycle_;
          if (split_) ++cover["split data port " + std::to_string(port)];
        }
        req.valid = false;
      } else if (port == 0 && req.valid && req.rmw() && !undo_ready_) {
        ++cover["store held by undo_ready"];
      }
    }
    if (batch.data[0] && batch.data[1] && !batch.data_req[0].refused && !batch.data_req[1].refused &&
        (batch.data_req[0].addr >> 3 & (tcm::kRows - 1)) == (batch.data_req[1].addr >> 3 & (tcm::kRows - 1)))
      ++cover["both data ports on one row in one cycle"];
    if (batch.data[0] && batch.data[1] && !batch.data_req[0].refused && !batch.data_req[1].refused)
      ++cover["both data ports in one cycle"];
    if (data_[0].valid && fetch_[0].valid && TB_TCM_ID == 0 && (data_[0].addr >> 14) == (fetch_[0].word >> 11))
      ++cover["fetch and data on one bank"];
    for (int port = 0; port < kPorts; ++port) {
      FetchReq& req = fetch_[port];
      if (TB_TCM_ID == 0 && req.valid && fetch_ready[port]) {
        req.refused = !owns(port, req.word);
        batch.fetch[port] = true;
        batch.fetch_req[port] = req;
        if (req.refused) ++cover["refused fetch port " + std::to_string(port)];
        req.valid = false;
      }
    }
    if (batch.fetch[0] && batch.fetch[1] && !batch.fetch_req[0].refused && !batch.fetch_req[1].refused)
      ++cover["both fetch ports in one cycle"];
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
    const bool any = batch.data[0] || batch.data[1] || batch.fetch[0] || batch.fetch[1] || batch.win || batch.unwind;
    if (any) pending_.push_back(batch);
    if (present_at_release && any) {
      ++cover["access after reset"];
      if (cycle_ == release_cycle) ++cover["access in the first cycle after reset"];
      present_at_release = false;
    }
  }

  void count_data(const DataReq& req, int word) {
    static const char* kSize[4] = {"b", "h", "w", "d"};
    if (req.amo != tcm::kAmoNone) {
      ++cover["amo op " + std::to_string(req.amo) + " " + kSize[req.size]];
    } else if (req.write) {
      ++cover[std::string("store ") + kSize[req.size]];
    } else {
      ++cover[std::string("load ") + kSize[req.size]];
      const auto last = last_rmw_.find(word);
      if (last != last_rmw_.end()) {
        const uint64_t presented = req.first - last->second;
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
    const bool data_rsp_seen[kPorts] = {bool(dut_->data_rsp_valid), bool(dut_->data1_rsp_valid)};
    const bool fetch_rsp_seen[kPorts] = {bool(dut_->fetch_rsp_valid), bool(dut_->fetch1_rsp_valid)};
    if (in_reset_) {
      // the outputs settle at the first clock edge after construction
      if (cycle_ > 0 && (data_rsp_seen[0] || data_rsp_seen[1] || fetch_rsp_seen[0] || fetch_rsp_seen[1] ||
                         dut_->win_rsp_valid || dut_->undo_valid || corr_seen || uncorr_seen))
        fail("output valid in reset: %d %d %d %d %d %d %02x %02x", data_rsp_seen[0], data_rsp_seen[1], fetch_rsp_seen[0],
             fetch_rsp_seen[1], dut_->win_rsp_valid, dut_->undo_valid, corr_seen, uncorr_seen);
      return;
    }

    Reports reports;
    bool data_rsp[kPorts] = {false, false};
    uint64_t data_rdata[kPorts] = {0, 0};
    bool data_err[kPorts] = {false, false};
    bool data_refused[kPorts] = {false, false};
    bool fetch_rsp[kPorts] = {false, false};
    uint64_t fetch_data[kPorts] = {0, 0};
    bool fetch_err[kPorts] = {false, false};
    bool fetch_refused[kPorts] = {false, false};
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
      reports.slot_addr[kSlotScrub] = scrub_word;
      reports.slot_corr[kSlotScrub] = (corr_seen >> tcm::kSrcScrub) & 1;
      reports.slot_uncorr[kSlotScrub] = (uncorr_seen >> tcm::kSrcScrub) & 1;
      reports.corr |= corr_seen & (1u << tcm::kSrcScrub);
      reports.uncorr |= uncorr_seen & (1u << tcm::kSrcScrub);
    }

    while (!pending_.empty() && pending_.front().cycle + 2 <= cycle_) {
      const Batch batch = pending_.front();
      pending_.pop_front();
      if (batch.cycle + 2 != cycle_) {
        fail("batch from cycle %llu missed", static_cast<unsigned long long>(batch.cycle));
        continue;
      }
      if (batch.unwind) memory_.write(batch.unwind_req.word, batch.unwind_req.data);
      for (int port = 0; port < kPorts; ++port) {
        if (!batch.fetch[port]) continue;
        const int word = batch.fetch_req[port].word;
        fetch_rsp[port] = true;
        if (batch.fetch_req[port].refused) {
          fetch_err[port] = true;
          fetch_refused[port] = true;
          continue;
        }
        const auto read = memory_.read(word);
        fetch_data[port] = read.data;
        fetch_err[port] = read.dbl;
        note(read, tcm::kSrcFetch, port == 0 ? kSlotFetch0 : kSlotFetch1, word, reports);
      }
      for (int port = 0; port < kPorts; ++port) {
        if (!batch.data[port]) continue;
        const DataReq& req = batch.data_req[port];
        const int word = req.addr >> 3;
        const int offset = req.addr & 7;
        const bool returns = !req.write || req.amo != tcm::kAmoNone;
        if (req.refused) {
          // an error for loads and amos, and a refused store simply has no effect
          if (returns) {
            data_rsp[port] = true;
            data_err[port] = true;
            data_refused[port] = true;
          }
          continue;
        }
        const auto read = memory_.read(word);
        if (returns) {
          data_rsp[port] = true;
          data_rdata[port] = read.data;
          data_err[port] = read.dbl;
        }
        note(read, req.rmw() ? tcm::kSrcMerge : tcm::kSrcData, port == 0 ? kSlotData0 : kSlotData1, word, reports);
        if (req.rmw() && !read.dbl) {
          uint64_t value;
          if (req.amo != tcm::kAmoNone) {
            value = tcm::amo_apply(req.amo, req.size, offset, read.data, req.wdata);
          } else {
            const uint64_t mask = tcm::byte_mask(req.size, offset);
            value = (read.data & ~mask) | ((req.wdata << (8 * offset)) & mask);
          }
          memory_.write(word, value);
          if (port == 0) {
            undo = true;
            undo_word = word;
            undo_data = read.data;
          }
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
        note(read, tcm::kSrcWindow, kSlotWindow, word, reports);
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
    const uint64_t data_rdata_seen[kPorts] = {dut_->data_rsp_rdata, dut_->data1_rsp_rdata};
    const bool data_err_seen[kPorts] = {bool(dut_->data_rsp_err), bool(dut_->data1_rsp_err)};
    const uint64_t fetch_data_seen[kPorts] = {dut_->fetch_rsp_data, dut_->fetch1_rsp_data};
    const bool fetch_err_seen[kPorts] = {bool(dut_->fetch_rsp_err), bool(dut_->fetch1_rsp_err)};
    for (int port = 0; port < kPorts; ++port) {
      if (data_rsp_seen[port] != data_rsp[port])
        fail("data_rsp_valid on port %d is %d, expected %d", port, data_rsp_seen[port], data_rsp[port]);
      // a refused access answers with an error and no defined data
      if (data_refused[port] && data_rsp_seen[port]) {
        if (!data_err_seen[port]) fail("refused data access on port %d answered without error", port);
        ++refused_responses;
      } else if (data_rsp[port] && (data_rdata_seen[port] != data_rdata[port] || data_err_seen[port] != data_err[port])) {
        fail("data response on port %d %016llx err %d, expected %016llx err %d", port,
             static_cast<unsigned long long>(data_rdata_seen[port]), data_err_seen[port],
             static_cast<unsigned long long>(data_rdata[port]), data_err[port]);
      }
      if (fetch_rsp_seen[port] != fetch_rsp[port])
        fail("fetch_rsp_valid on port %d is %d, expected %d", port, fetch_rsp_seen[port], fetch_rsp[port]);
      if (fetch_refused[port] && fetch_rsp_seen[port]) {
        if (!fetch_err_seen[port]) fail("refused fetch on port %d answered without error", port);
        ++refused_responses;
      } else if (fetch_rsp[port] &&
                 (fetch_data_seen[port] != fetch_data[port] || fetch_err_seen[port] != fetch_err[port])) {
        fail("fetch response on port %d %016llx err %d, expected %016llx err %d", port,
             static_cast<unsigned long long>(fetch_data_seen[port]), fetch_err_seen[port],
             static_cast<unsigned long long>(fetch_data[port]), fetch_err[port]);
      }
    }
    if (dut_->win_rsp_valid != win_rsp) fail("win_rsp_valid %d, expected %d", dut_->win_rsp_valid, win_rsp);
    if (win_rsp && (dut_->win_rsp_rdata != win_rdata || dut_->win_rsp_err != win_err))
      fail("window response %08x err %d, expected %08x err %d", dut_->win_rsp_rdata, dut_->win_rsp_err, win_rdata,
           win_err);
    if (dut_->undo_valid != undo) fail("undo_valid %d, expected %d", dut_->undo_valid, undo);
    if (undo && (dut_->undo_addr != undo_word || dut_->undo_data != undo_data))
      fail("undo entry %d %016llx, expected %d %016llx", dut_->undo_addr,
           static_cast<unsigned long long>(dut_->undo_data), undo_word, static_cast<unsigned long long>(undo_data));
    if (corr_seen != reports.corr || uncorr_seen != reports.uncorr)
      fail("reports corrected %02x uncorrectable %02x, expected %02x %02x", corr_seen, uncorr_seen, reports.corr,
           reports.uncorr);
    if (reports.corr | reports.uncorr) {
      // uncorrectable before corrected, each in slot order
      int expected = -1;
      for (int pass = 0; pass < 2 && expected < 0; ++pass)
        for (int slot = 0; slot < kSlots && expected < 0; ++slot)
          if (pass == 0 ? reports.slot_uncorr[slot] : reports.slot_corr[slot]) expected = reports.slot_addr[slot];
      if (dut_->err_addr != expected) fail("err_addr %d, expected %d", dut_->err_addr, expected);
    }
  }

  void note(const tcm::Secded::Decoded& read, int source, int slot, int word, Reports& reports) {
    if (read.single) {
      reports.corr |= 1u << source;
      reports.slot_corr[slot] = true;
    }
    if (read.dbl) {
      reports.uncorr |= 1u << source;
      reports.slot_uncorr[slot] = true;
      ++uncorrectable_reads;
    }
    reports.slot_addr[slot] = word;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vcw_tcm> dut_;
  std::mt19937_64 rng_;
  Memory memory_;
  uint64_t seed_;
  VlUnpacked<VlWide<3>, tcm::kRows>* ram_[tcm::kBanks];
  std::vector<uint16_t> hot_;
  Traffic traffic_;
  DataReq data_[kPorts];
  FetchReq fetch_[kPorts];
  bool split_ = false;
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

// both port groups in split mode, each mostly in its own half
Traffic split_traffic() {
  Traffic traffic;
  traffic.data = 0.7;
  traffic.fetch = 0.5;
  traffic.data1 = 0.7;
  traffic.fetch1 = 0.5;
  traffic.win = 0.1;
  traffic.cross = 0.05;
  traffic.undo_ready = 0.8;
  return traffic;
}

int test_split_random(Bench& bench) {
  bench.set_split(true);
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  bench.set_scrub(true, 7);
  Traffic traffic = split_traffic();
  traffic.inject = 0.2;
  bench.set_traffic(traffic);
  bench.run(60000);
  bench.drain();
  int failures = bench.compare_storage("after split traffic");
  for (int port = 0; port < kPorts; ++port) {
    failures += require(bench, "split data port " + std::to_string(port), 1000);
    failures += require(bench, "refused data port " + std::to_string(port), 100);
    if (TB_TCM_ID == 0) failures += require(bench, "refused fetch port " + std::to_string(port), 100);
  }
  failures += require(bench, "both data ports in one cycle", 1000);
  failures += require(bench, "both data ports on one row in one cycle", 10);
  if (TB_TCM_ID == 0) failures += require(bench, "both fetch ports in one cycle", 1000);
  failures += require(bench, "window partial write");
  failures += require(bench, "inject single");
  failures += require(bench, "inject double");
  if (bench.scrub_corrections == 0) {
    std::printf("ERROR the scrubber corrected nothing in split mode\n");
    ++failures;
  }
  std::printf("split random: %llu cycles, refused responses %llu, uncorrectable reads %llu\n",
              static_cast<unsigned long long>(bench.cycle()), static_cast<unsigned long long>(bench.refused_responses),
              static_cast<unsigned long long>(bench.uncorrectable_reads));
  return failures;
}

// each port on its own half and on the other, with uncorrectable words in the other half
int test_split_bank(Bench& bench) {
  bench.set_split(true);
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  std::mt19937_64 rng(bench.seed() * 1000 + 83);
  int failures = 0;
  const uint64_t start_uncorrectable = bench.uncorrectable_reads;
  for (int i = 0; i < 100; ++i) {
    for (int port = 0; port < kPorts; ++port) {
      const int row = static_cast<int>(rng() % (2 * tcm::kRows));
      const int own = (port << 12) | row;
      const int other = ((1 - port) << 12) | row;

      // the other half holds a double error that a bank read would report
      tcm::Codeword broken = bench.model().raw(other);
      broken.data ^= 3ull << (rng() % 62);
      bench.poke_both(other, broken);
      const tcm::Codeword before = bench.peek(other);

      bench.store(own, 3, 0, rng(), port);
      bench.store(other, static_cast<int>(rng() % 4), static_cast<int>(rng() % 8), rng(), port);
      bench.settle();
      bench.load(other, static_cast<int>(rng() % 4), port);
      bench.settle();
      bench.amo(other, 3, tcm::kAmoAdd, 1, port);
      bench.settle();
      if (TB_TCM_ID == 0) {
        bench.fetch(other, port);
        bench.settle();
        bench.fetch(own, port);
        bench.settle();
      }
      bench.load(own, 3, port);
      bench.settle();
      if (bench.peek(other) != before) {
        std::printf("ERROR port %d changed word %d of the other half\n", port, other);
        ++failures;
      }

      // put a valid word back through the window
      bench.window(true, other * 2, 0, 0xf, 0);
      bench.settle();
      bench.window(true, other * 2 + 1, 0, 0xf, 0);
      bench.settle();
    }

    // the same row of both halves in one cycle, both taken at once
    const int row = static_cast<int>(rng() % (2 * tcm::kRows));
    bench.store(row, 3, 0, rng(), 0);
    bench.store((1 << 12) | row, 3, 0, rng(), 1);
    bench.step();
    bench.step();
    if (bench.data_pending(0) || bench.data_pending(1)) {
      std::printf("ERROR stores to row %d of both halves were not taken together\n", row);
      ++failures;
    }
    bench.settle();
  }
  // only the window writes over the broken words read them
  if (bench.uncorrectable_reads - start_uncorrectable != 2 * 100) {
    std::printf("ERROR %llu uncorrectable reads, expected only the %d window repairs\n",
                static_cast<unsigned long long>(bench.uncorrectable_reads - start_uncorrectable), 2 * 100);
    ++failures;
  }
  failures += require(bench, "both data ports on one row in one cycle", 100);
  failures += require(bench, "refused data port 0", 300);
  failures += require(bench, "refused data port 1", 300);
  failures += bench.compare_storage("after split bank test");

  // lockstep: port group 1 is refused everywhere
  bench.set_split(false);
  bench.functional_reset(1, 2);
  for (int i = 0; i < 50; ++i) {
    const int word = static_cast<int>(rng() % tcm::kWords);
    bench.load(word, 3, 1);
    bench.settle();
    bench.store(word, 3, 0, rng(), 1);
    bench.settle();
    if (TB_TCM_ID == 0) {
      bench.fetch(word, 1);
      bench.settle();
    }
    bench.load(word, 3, 0);
    bench.settle();
  }
  failures += bench.compare_storage("after port group 1 in lockstep");
  std::printf("split bank: %llu refused responses\n", static_cast<unsigned long long>(bench.refused_responses));
  return failures;
}

// the mode follows cfg_split at each release, with traffic up to the reset and from the first open cycle
int test_split_reset(Bench& bench) {
  bench.por();
  bench.wait_init();
  bench.model().clear_all();
  bench.set_scrub(true, 3);
  std::mt19937_64 rng(bench.seed() * 1000 + 97);
  int failures = 0;
  int first_cycle = 0;
  for (int round = 0; round < 40; ++round) {
    Traffic traffic = bench.split() ? split_traffic() : busy_traffic();
    if (!bench.split()) {
      traffic.data1 = 0.2;
      traffic.fetch1 = 0.2;
    }
    bench.set_traffic(traffic);
    bench.run(200 + static_cast<int>(rng() % 800));
    const bool next_split = (rng() & 1) != 0;
    bench.set_traffic(Traffic());
    bench.functional_reset(1 + static_cast<int>(rng() % 3), 1 + static_cast<int>(rng() % 4));
    bench.set_split(next_split);
    bench.clear_requests();
    failures += bench.compare_storage("after a functional reset") != 0;

    // one request per port waits from the release, to the half it owns in the new mode
    const int word = static_cast<int>(rng() % (tcm::kWords / 2));
    bench.load(word, 3, 0);
    bench.store((1 << 12) | word, 3, 0, rng(), 1);
    bench.present_at_release = true;
    const uint64_t before = bench.cover["access in the first cycle after reset"];
    bench.step();
    bench.step();
    if (bench.cover["access in the first cycle after reset"] != before) ++first_cycle;
    if (bench.data_pending(0) || bench.data_pending(1)) {
      std::printf("ERROR requests present at the release of round %d still wait\n", round);
      ++failures;
    }
  }
  bench.set_traffic(Traffic());
  bench.drain();
  failures += bench.compare_storage("at the end");
  if (first_cycle != 40) {
    std::printf("ERROR only %d of 40 releases took a request in their first open cycle\n", first_cycle);
    ++failures;
  }
  failures += require(bench, "refused data port 1", 10);
  failures += require(bench, "split data port 1", 10);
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
        {"starve", test_starve},         {"split_random", test_split_random},
        {"split_bank", test_split_bank}, {"split_reset", test_split_reset}};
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
