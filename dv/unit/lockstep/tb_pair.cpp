#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vcw_lockstep_pair.h"
#include "Vcw_lockstep_pair___024root.h"
#include "verilated.h"

namespace {

// every core input in one bus, as the checker copy: 617 bits, with the load data of the tcm data
// port in bits 352 to 415
constexpr int kInBits = 617;
constexpr int kInWords = (kInBits + 31) / 32;
constexpr int kLoadDataLsb = 352;
constexpr int kCheckDepth = 2;
constexpr int kThirdDepth = 4;

// vote results from the fourth compare after release, two cycles later
constexpr uint64_t kVoteFirst = 6;

using Bus = std::vector<uint32_t>;

int failures = 0;

void fail(const std::string &what, uint64_t cycle) {
  if (failures < 40) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  failures++;
}

template <std::size_t N>
Bus read_bus(const VlWide<N> &wide) {
  Bus bus(kInWords);
  for (int i = 0; i < kInWords; i++) bus[i] = wide[i];
  bus[kInWords - 1] &= (1u << (kInBits % 32)) - 1;
  return bus;
}

template <std::size_t N>
void randomize(VlWide<N> &wide, std::mt19937_64 &random, int bits) {
  for (int i = 0; i < (bits + 31) / 32; i++) wide[i] = (uint32_t)random();
  if (bits % 32) wide[(bits - 1) / 32] &= (1u << (bits % 32)) - 1;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : random_(seed) {
    top_.reset(new Vcw_lockstep_pair(&context_));
    root_ = top_->rootp;
  }

  Vcw_lockstep_pair *top() { return top_.get(); }
  Vcw_lockstep_pair___024root *root() { return root_; }
  uint64_t cycle() const { return cycle_; }

  bool triple = true;
  bool halt_random = true;
  bool halt = true;

  // freeze and tap desynchronize the cores, so they stay off where the vote is checked
  bool freeze_random = false;

  // random values on every input that reaches the cores; split mode stays off
  void drive() {
    auto &t = *top_;
    t.irq_ext = random_() & 1;
    t.irq_timer = random_() & 1;
    t.irq_soft = random_() & 1;
    t.debug_req = random_() & 1;
    t.mtime = random_();
    t.cfg_boot_addr = (uint32_t)random_();
    t.cfg_debug_addr = (uint32_t)random_();
    t.cfg_selftest_period = 0;
    t.ctl_halt = halt_random ? (random_() & 1) : halt;
    t.rb_flush = (random_() % 8) == 0;
    t.rb_input_hold = random_() & 1;
    t.rb_irq_holdoff = random_() & 1;
    t.rb_ckpt_req = random_() & 1;
    t.rb_replay_active = random_() & 1;
    t.rb_replay_event_valid = random_() & 1;
    t.rb_replay_event_step = random_();
    t.rb_replay_event_kind = random_() & 3;
    t.rb_replay_event_cause = random_() & 15;
    t.rb_replay_read_valid = random_() & 1;
    t.rb_replay_read_value = random_();
    t.rb_restore_valid = random_() & 1;
    t.rb_restore_index = random_() & 63;
    randomize(t.rb_restore_code, random_, 72);
    t.main_imem_req_ready = random_() & 1;
    t.main_imem_rsp_valid = random_() & 1;
    t.main_imem_rsp_data = random_();
    t.main_imem_rsp_err = random_() & 1;
    t.main_dmem_req_ready = random_() & 1;
    t.main_dmem_rsp_valid = random_() & 1;
    t.main_dmem_rsp_rdata = random_();
    t.main_dmem_rsp_err = random_() & 1;
    t.main_dev_rsp_valid = random_() & 1;
    t.main_dev_rsp_rdata = random_();
    t.main_dev_rsp_err = random_() & 1;
    t.cmp_mask = 0;
    t.cmp_third_mask = 0;
    t.cfg_split = 0;
    t.cfg_triple = triple;
    t.rb_freeze_third = freeze_random && (random_() & 1);
    t.rb_freeze_check = freeze_random && (random_() & 1);
    t.rb_tap_donor = freeze_random && (random_() & 1);
    t.rb_donor_sel = random_() & 1;
    t.clk = 0;
    top_->eval();
  }

  void edge() {
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      drive();
      edge();
    }
    top_->rst_n = 1;
    release_ = cycle_;
  }

  uint64_t since_release() const { return cycle_ - release_; }

 private:
  VerilatedContext context_;
  std::unique_ptr<Vcw_lockstep_pair> top_;
  Vcw_lockstep_pair___024root *root_;
  std::mt19937_64 random_;
  uint64_t cycle_ = 0;
  uint64_t release_ = 0;
};

Bus main_bus(Bench &bench) { return read_bus(bench.root()->cw_lockstep_pair__DOT__main_in_bus); }
Bus check_bus(Bench &bench) { return read_bus(bench.root()->cw_lockstep_pair__DOT__check_in_bus); }
Bus third_bus(Bench &bench) { return read_bus(bench.root()->cw_lockstep_pair__DOT__third_in_bus); }

uint32_t *stage_flop(Bench &bench, bool third, int stage) {
  auto *root = bench.root();
  if (third) {
    switch (stage) {
      case 0: return root->cw_lockstep_pair__DOT__u_skew__DOT__g_third__DOT__u_third_skew__DOT__g_stage__BRA__0__KET____DOT__skew_stage_q.data();
      case 1: return root->cw_lockstep_pair__DOT__u_skew__DOT__g_third__DOT__u_third_skew__DOT__g_stage__BRA__1__KET____DOT__skew_stage_q.data();
      case 2: return root->cw_lockstep_pair__DOT__u_skew__DOT__g_third__DOT__u_third_skew__DOT__g_stage__BRA__2__KET____DOT__skew_stage_q.data();
      default: return root->cw_lockstep_pair__DOT__u_skew__DOT__g_third__DOT__u_third_skew__DOT__g_stage__BRA__3__KET____DOT__skew_stage_q.data();
    }
  }
  if (stage == 0) return root->cw_lockstep_pair__DOT__u_skew__DOT__u_check_skew__DOT__g_stage__BRA__0__KET____DOT__skew_stage_q.data();
  return root->cw_lockstep_pair__DOT__u_skew__DOT__u_check_skew__DOT__g_stage__BRA__1__KET____DOT__skew_stage_q.data();
}

void flip(Bus &bus, int bit) { bus[bit / 32] ^= 1u << (bit % 32); }

// Each cycle the checker's inputs must be the main inputs of two cycles before and the third
// core's those of four cycles before, except for the planted flips. The load data input of each
// core must show the same value as its copy of the bus.
class DelayModel {
 public:
  struct Plant {
    bool third;
    uint64_t cycle;  // cycle in which the flipped value leaves the delay
    int bit;
  };

  void record(uint64_t cycle, const Bus &main) {
    history_[cycle] = main;
    if (cycle > 16) history_.erase(cycle - 16);
  }

  Bus expected(uint64_t cycle, int depth, uint64_t release) const {
    if (cycle < release + depth) return Bus(kInWords, 0);
    return history_.at(cycle - depth);
  }

  std::vector<Plant> plants;

 private:
  std::map<uint64_t, Bus> history_;
};

uint64_t load_data(const Bus &bus) {
  uint64_t value = 0;
  for (int bit = 0; bit < 64; bit++) {
    int at = kLoadDataLsb + bit;
    value |= (uint64_t)((bus[at / 32] >> (at % 32)) & 1) << bit;
  }
  return value;
}

void check_cycle(Bench &bench, DelayModel &model, uint64_t release) {
  uint64_t now = bench.cycle();
  auto *root = bench.root();
  Bus main = main_bus(bench);
  model.record(now, main);

  // the bus carries the load data where the test expects it
  if (load_data(main) != bench.top()->main_dmem_rsp_rdata) fail("load data not at the expected bus bits", now);

  Bus check_expected = model.expected(now, kCheckDepth, release);
  Bus third_expected = model.expected(now, kThirdDepth, release);
  for (const auto &plant : model.plants) {
    if (plant.cycle != now) continue;
    flip(plant.third ? third_expected : check_expected, plant.bit);
  }
  Bus check = check_bus(bench);
  Bus third = third_bus(bench);
  if (check != check_expected) fail("checker inputs differ from the main inputs of two cycles before", now);
  if (third != third_expected) fail("third-core inputs differ from the main inputs of four cycles before", now);

  // each core's load data input follows its own copy
  uint64_t check_port = root->cw_lockstep_pair__DOT__check_dmem_rsp_rdata;
  uint64_t third_port = root->cw_lockstep_pair__DOT__g_third__DOT__third_dmem_rsp_rdata;
  if (check_port != load_data(check)) fail("checker load data input differs from its copy", now);
  if (third_port != load_data(third)) fail("third-core load data input differs from its copy", now);
}

// freeze and tap reach the cores at once, the tap only the selected donor, and the donor port
// and the signatures follow the cores; the third core's freeze is the input itself
void check_donor(Bench &bench) {
  auto *root = bench.root();
  auto &t = *bench.top();

  bool tap_third = t.rb_tap_donor && !t.rb_donor_sel;
  bool tap_check = t.rb_tap_donor && t.rb_donor_sel;
  if (root->cw_lockstep_pair__DOT__check_ctl_freeze != t.rb_freeze_check)
    fail("checker freeze not applied directly", bench.cycle());
  if (root->cw_lockstep_pair__DOT__g_third__DOT__third_ctl_tap != tap_third ||
      root->cw_lockstep_pair__DOT__check_ctl_tap != tap_check)
    fail("tap not applied to the selected donor alone", bench.cycle());

  bool from_check = t.rb_donor_sel;
  uint64_t donor_data = from_check ? root->cw_lockstep_pair__DOT__check_ret_rd_data
                                   : root->cw_lockstep_pair__DOT__g_third__DOT__third_ret_rd_data;
  uint64_t donor_step = from_check ? root->cw_lockstep_pair__DOT__check_ret_step
                                   : root->cw_lockstep_pair__DOT__g_third__DOT__third_ret_step;
  bool donor_valid = from_check ? root->cw_lockstep_pair__DOT__check_ret_valid
                                : root->cw_lockstep_pair__DOT__g_third__DOT__third_ret_valid;
  bool donor_tap = from_check ? root->cw_lockstep_pair__DOT__check_ckpt_tap_valid
                              : root->cw_lockstep_pair__DOT__g_third__DOT__third_ckpt_tap_valid;
  if (t.donor_ret_rd_data != donor_data || t.donor_ret_step != donor_step || t.donor_ret_valid != donor_valid ||
      t.donor_tap_valid != donor_tap)
    fail("donor port does not follow the selected core", bench.cycle());
  if (t.main_sig_value != root->cw_lockstep_pair__DOT__main_sig ||
      t.check_sig_value != root->cw_lockstep_pair__DOT__check_sig ||
      t.third_sig_value != root->cw_lockstep_pair__DOT__g_third__DOT__third_sig)
    fail("signature outputs do not follow the cores", bench.cycle());
}

// the compare copies of the signatures, two and four cycles behind the cores
struct SigHistory {
  std::deque<uint64_t> main;
  std::deque<uint64_t> check;
};

void check_sig_copies(Bench &bench, SigHistory &history) {
  auto *root = bench.root();
  auto &t = *bench.top();
  history.main.push_front(root->cw_lockstep_pair__DOT__main_sig);
  history.check.push_front(root->cw_lockstep_pair__DOT__check_sig);
  if (history.main.size() > 5) history.main.pop_back();
  if (history.check.size() > 3) history.check.pop_back();
  if (history.main.size() > 2 && t.main_sig_d2 != history.main[2])
    fail("main signature copy not two cycles behind the main core", bench.cycle());
  if (history.main.size() > 4 && t.main_sig_d4 != history.main[4])
    fail("main signature copy not four cycles behind the main core", bench.cycle());
  if (history.check.size() > 2 && t.check_sig_d2 != history.check[2])
    fail("checker signature copy not two cycles behind the checker", bench.cycle());
}

// every input reaches the third core exactly four cycles late, reset release included, and the
// three cores, fed the same inputs, agree in every vote
void test_delay(uint64_t seed) {
  Bench bench(seed);
  DelayModel model;
  bench.reset(3);
  uint64_t release = bench.cycle();
  auto *root = bench.root();
  int votes = 0;
  SigHistory history;
  for (int i = 0; i < 3000; i++) {
    bench.drive();
    check_cycle(bench, model, release);
    check_sig_copies(bench, history);
    uint64_t since = bench.since_release();
    bool check_rst = root->cw_lockstep_pair__DOT__check_rst_n;
    bool third_rst = root->cw_lockstep_pair__DOT__third_rst_n;
    if (check_rst != (since >= kCheckDepth)) fail("checker reset release not two cycles after the main core's", bench.cycle());
    if (third_rst != (since >= kThirdDepth)) fail("third-core reset release not four cycles after the main core's", bench.cycle());

    auto &t = *bench.top();
    if (t.cmp_alarm) fail("main/checker alarm with identical inputs", bench.cycle());
    if (t.cmp_third_alarm) fail("third-core alarm with identical inputs", bench.cycle());
    bool voting = since >= kVoteFirst;
    if (t.cmp_vote_main != voting || t.cmp_vote_check != voting || t.cmp_vote_split)
      fail("vote of three agreeing cores wrong", bench.cycle());
    if (voting) votes++;
    check_donor(bench);
    bench.edge();
  }
  std::printf("delay: %d cycles of agreeing votes\n", votes);
}

// freeze, tap, donor port and signatures, with freeze and tap toggling at random
void test_donor(uint64_t seed) {
  Bench bench(seed);
  bench.freeze_random = true;
  bench.reset(3);
  for (int i = 0; i < 1000; i++) {
    bench.drive();
    check_donor(bench);
    bench.edge();
  }
  std::printf("donor: done\n");
}


// a flipped bit in each stage of both delays reaches only its own core, at the cycle at which
// that stage's value leaves the delay
void test_stage_flips(uint64_t seed) {
  Bench bench(seed);
  std::mt19937 random(seed + 1);
  DelayModel model;
  bench.reset(3);
  uint64_t release = bench.cycle();
  for (int i = 0; i < 10; i++) {
    bench.drive();
    check_cycle(bench, model, release);
    bench.edge();
  }
  int planted = 0;
  for (int round = 0; round < 40; round++) {
    for (int third = 0; third < 2; third++) {
      int depth = third ? kThirdDepth : kCheckDepth;
      for (int stage = 0; stage < depth; stage++) {
        // load data for half of the flips, any other input bit for the rest
        int bit = (round % 2) ? kLoadDataLsb + (int)(random() % 64) : (int)(random() % kInBits);

        // The value in stage s leaves the delay after depth-1-s more edges. A stage other than
        // the first is reached by flipping the stage before it just ahead of the edge, so that
        // the flipped value is read by the clocked logic and never by a stale copy.
        bench.drive();
        check_cycle(bench, model, release);
        uint64_t resident = bench.cycle() + 1;
        if (stage > 0) stage_flop(bench, third, stage - 1)[bit / 32] ^= 1u << (bit % 32);
        bench.edge();
        if (stage == 0) stage_flop(bench, third, 0)[bit / 32] ^= 1u << (bit % 32);
        model.plants.push_back({third != 0, resident + (uint64_t)(depth - 1 - stage), bit});
        planted++;
        for (int i = 0; i < 8; i++) {
          bench.drive();
          check_cycle(bench, model, release);
          bench.edge();
        }
      }
    }
  }
  std::printf("stage flips: %d planted\n", planted);
}

// the third core leaves reset four cycles after the main core in triple-core mode and stays in
// reset otherwise, through boot hold and the run
void test_park(uint64_t seed) {
  for (int triple = 0; triple < 2; triple++) {
    Bench bench(seed);
    bench.triple = triple;
    bench.halt_random = false;
    bench.halt = true;
    bench.reset(3);
    auto *root = bench.root();
    for (int i = 0; i < 60; i++) {
      if (i == 20) bench.halt = false;
      bench.drive();
      bool third_rst = root->cw_lockstep_pair__DOT__third_rst_n;
      bool expected = triple && bench.since_release() >= kThirdDepth;
      if (third_rst != expected) fail(triple ? "third core not released in triple-core mode" : "third core out of reset outside triple-core mode", bench.cycle());
      bench.edge();
    }
  }
  std::printf("park: done\n");
}

// a restore word reaches the third core four cycles late and is decoded there on its own
void test_restore(uint64_t seed) {
  Bench bench(seed);
  bench.reset(3);
  std::deque<bool> main_uncorr;
  int uncorrectable = 0;
  for (int i = 0; i < 2000; i++) {
    bench.drive();
    auto &t = *bench.top();
    main_uncorr.push_back(t.restore_uncorr_main);
    if (main_uncorr.size() > 5) main_uncorr.pop_front();
    if (bench.since_release() >= kThirdDepth && main_uncorr.size() == 5) {
      if (t.restore_uncorr_third != main_uncorr.front()) fail("restore error of the third core not four cycles late", bench.cycle());
      if (t.restore_uncorr_third) uncorrectable++;
    }
    bench.edge();
  }
  if (!uncorrectable) fail("no uncorrectable restore word met", bench.cycle());
  std::printf("restore: %d uncorrectable words seen by the third core\n", uncorrectable);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  test_delay(seed);
  test_donor(seed);
  test_stage_flips(seed);
  test_park(seed);
  test_restore(seed);
  std::printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
