#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <map>
#include <random>
#include <vector>

#include "Vcw_lockstep_harness.h"
#include "Vcw_lockstep_harness___024root.h"
#include "verilated.h"

// the harness is built with and without the vote compares
#ifndef CW_HARNESS_TRIPLE
#define CW_HARNESS_TRIPLE 1
#endif

namespace {

constexpr int kWords = 22;
constexpr int kTotalBits = 675;

struct Lane {
  const char *name;
  int lsb;
  int width;
};

const Lane kLanes[] = {
    {"fetch", 0, 33},     {"data", 33, 104}, {"dev", 137, 101}, {"retire", 238, 302},
    {"sig", 540, 64},     {"ckpt", 604, 66}, {"status", 670, 5},
};
constexpr int kLaneCount = 7;

// compare sets of each comparator: main/checker, third/checker, third/main
constexpr bool kTriple = CW_HARNESS_TRIPLE != 0;
constexpr int kSets = kTriple ? 3 : 1;
constexpr int kSetMain = 0;
constexpr int kSetThirdCheck = 1;
constexpr int kSetThirdMain = 2;

// SELFTEST_STATUS fields
constexpr uint32_t kStBootDone = 1u << 0;
constexpr uint32_t kStFail = 1u << 1;
constexpr uint32_t kStBusy = 1u << 2;
constexpr int kStFailLaneLsb = 4;
constexpr int kStFailSide = 7;
constexpr int kStFailSetLsb = 12;
constexpr int kStNextSetLsb = 14;
constexpr int kStPassLsb = 16;

// boot round: first step issued in cycle 2 after release, four cycles a step, 14 steps in
// lockstep mode and 42 in triple-core mode
constexpr uint64_t kBootBusyLockstep = 2 + 4 * 14;
constexpr uint64_t kBootBusyTriple = 2 + 4 * 42;

using Vec = std::vector<uint32_t>;

int failures = 0;

void fail(const char *what, uint64_t cycle) {
  if (failures < 40) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what);
  failures++;
}

bool lane_equal(const Vec &a, const Vec &b, const Lane &lane) {
  for (int bit = lane.lsb; bit < lane.lsb + lane.width; bit++)
    if (((a[bit / 32] >> (bit % 32)) ^ (b[bit / 32] >> (bit % 32))) & 1) return false;
  return true;
}

struct Flips {
  std::map<uint64_t, std::vector<int>> main, check, third;
};

class Bench {
 public:
  explicit Bench(uint64_t seed, bool forcing = false, bool triple = false) : random_(seed), triple_(triple) {
    context_.reset(new VerilatedContext);
    // forced rails and lanes break the bound checker's rules on purpose
    context_->assertOn(!forcing);
    top_.reset(new Vcw_lockstep_harness(context_.get()));
  }

  Vcw_lockstep_harness *top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  uint64_t release() const { return release_; }
  bool triple() const { return triple_; }

  Vec random_vec() {
    Vec value(kWords);
    for (auto &word : value) word = (uint32_t)random_();
    value[kWords - 1] &= (1u << (kTotalBits - 32 * (kWords - 1))) - 1;
    return value;
  }

  static void flip(Vec &value, int bit) { value[bit / 32] ^= 1u << (bit % 32); }

  // the program's output value of a cycle, which every healthy core drives in its own turn
  Vec prog(int64_t cycle) {
    if (cycle < 0) return Vec(kWords, 0);
    auto found = prog_.find((uint64_t)cycle);
    if (found != prog_.end()) return found->second;
    Vec value = random_vec();
    prog_[(uint64_t)cycle] = value;
    return value;
  }

  // apply reset for a few cycles; the first cycle after it is the release cycle
  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      cycle_with(random_vec(), random_vec(), random_vec());
    }
    top_->rst_n = 1;
    release_ = cycle_;
  }

  void set_mask(bool mask) { mask_ = mask; }
  void set_third_mask(bool mask) { third_mask_ = mask; }
  void set_triple(bool triple) { triple_ = triple; }
  void set_period(uint32_t period) { top_->selftest_period = period; }

  // one cycle: inputs for this cycle, optional poke of internal state, compare
  // outputs with the model, clock edge
  void cycle_with(const Vec &main, const Vec &check, const Vec &third) {
    if (!prog_.count(cycle_)) prog_[cycle_] = main;
    drive(main, check, third);
    if (poke) {
      poke(*this);
      top_->eval();
    }
    check_outputs();
    clock();
  }

  // cycle of the program stream: the checker two cycles and the third core four cycles behind,
  // each with its own flips; the third core is random while triple-core mode is off
  void step(const Flips &flips) {
    Vec main = prog((int64_t)cycle_);
    Vec check = prog((int64_t)cycle_ - 2);
    Vec third = triple_ ? prog((int64_t)cycle_ - 4) : random_vec();
    apply(flips.main, main);
    apply(flips.check, check);
    apply(flips.third, third);
    cycle_with(main, check, third);
  }

  // flip a bit of the copy that a vote compare of the next cycle sees, in the last stage of the
  // harness's own vote delay, so only that compare meets it
  void flip_vote_copy(int set, int bit) {
    auto *root = top_->rootp;
    if (set == kSetThirdCheck) {
      root->cw_lockstep_harness__DOT__u_check_vote_skew__DOT__g_stage__BRA__0__KET____DOT__skew_stage_q[bit / 32] ^=
          1u << (bit % 32);
      check_d2_flip_[cycle_ + 1].push_back(bit);
    } else {
      root->cw_lockstep_harness__DOT__u_main_vote_skew__DOT__g_stage__BRA__0__KET____DOT__skew_stage_q[bit / 32] ^=
          1u << (bit % 32);
      main_d4_flip_[cycle_ + 1].push_back(bit);
    }
  }

  std::function<void(Bench &)> poke;
  Vcw_lockstep_harness___024root *root() { return top_->rootp; }

  // expected alarm for this cycle from the model
  bool expected_alarm(uint64_t cycle) const {
    if (cycle < 2) return false;
    uint64_t compare = cycle - 2;
    if (!compare_valid(compare)) return false;
    auto main = main_.find(compare - 2);
    auto check = check_.find(compare);
    if (main == main_.end() || check == check_.end()) return false;
    return main->second != check->second;
  }

  bool expected_armed(uint64_t compare) const {
    for (uint64_t k = compare - 2; k <= compare; k++)
      if (masked_at(k)) return false;
    return true;
  }

  // vote results of this cycle from the model: the compare two cycles earlier of the third core
  // against the checker's value of two cycles before and the main core's of four
  struct Vote {
    bool alarm = false, main = false, check = false, split = false;
  };

  Vote expected_vote(uint64_t cycle) const {
    Vote vote;
    if (cycle < 2) return vote;
    uint64_t compare = cycle - 2;
    if (!vote_valid(compare)) return vote;
    Vec third = third_.at(compare);
    Vec main = main_.at(compare - 4);
    Vec check = check_.at(compare - 2);
    apply(main_d4_flip_, main, compare);
    apply(check_d2_flip_, check, compare);
    bool every_lane_one = true;
    for (const Lane &lane : kLanes)
      if (!lane_equal(third, main, lane) && !lane_equal(third, check, lane)) every_lane_one = false;
    vote.main = third == main;
    vote.check = third == check;
    vote.alarm = !vote.main || !vote.check;
    vote.split = every_lane_one && !vote.main && !vote.check;
    return vote;
  }

  bool rails_checked = true;
  bool votes_checked = true;
  bool pairs_checked = true;
  bool expect_pair_fault_next = false;
  bool alarm_forced = false;
  int selftest_faults = 0;
  int pair_faults = 0;
  int alarms = 0;
  int third_alarms = 0;
  std::vector<uint64_t> alarm_cycles;
  std::vector<uint64_t> third_alarm_cycles;
  std::map<uint64_t, Vote> votes_seen;

 private:
  static void apply(const std::map<uint64_t, std::vector<int>> &flips, Vec &value, uint64_t cycle) {
    auto found = flips.find(cycle);
    if (found == flips.end()) return;
    for (int bit : found->second) flip(value, bit);
  }

  void apply(const std::map<uint64_t, std::vector<int>> &flips, Vec &value) const { apply(flips, value, cycle_); }

  bool masked_at(uint64_t cycle) const {
    if (cycle < release_) return true;
    auto mask = mask_log_.find(cycle);
    return mask != mask_log_.end() && mask->second;
  }

  bool third_masked_at(uint64_t cycle) const {
    if (cycle < release_) return true;
    auto mask = third_mask_log_.find(cycle);
    return mask != third_mask_log_.end() && mask->second;
  }

  bool triple_at(uint64_t cycle) const {
    auto triple = triple_log_.find(cycle);
    return triple != triple_log_.end() && triple->second;
  }

  // a compare in cycle c counts when the mask was low from c-2 to c+1 and the
  // checker had left reset, i.e. c is at least two cycles after release
  bool compare_valid(uint64_t compare) const {
    if (compare < 2) return false;
    for (uint64_t k = compare - 2; k <= compare + 1; k++)
      if (masked_at(k)) return false;
    return true;
  }

  // a vote compare in cycle c counts in triple-core mode when the third mask was low and the
  // mode set from c-4 to c, and the mask still low in c+1
  bool vote_valid(uint64_t compare) const {
    if (!kTriple || compare < 4) return false;
    for (uint64_t k = compare - 4; k <= compare; k++)
      if (third_masked_at(k) || !triple_at(k)) return false;
    return !third_masked_at(compare + 1);
  }

  void drive(const Vec &main, const Vec &check, const Vec &third) {
    for (int i = 0; i < kWords; i++) {
      top_->main_out[i] = main[i];
      top_->check_out[i] = check[i];
      top_->third_out[i] = third[i];
    }
    top_->mask = mask_;
    top_->third_mask = third_mask_;
    top_->triple = triple_;
    main_[cycle_] = main;
    check_[cycle_] = check;
    third_[cycle_] = third;
    mask_log_[cycle_] = mask_;
    third_mask_log_[cycle_] = third_mask_;
    triple_log_[cycle_] = triple_;
    top_->clk = 0;
    top_->eval();
  }

  void check_outputs() {
    if (!top_->rst_n) return;
    bool expected = expected_alarm(cycle_) || alarm_forced;
    alarm_forced = false;
    if (top_->alarm != expected) fail(expected ? "alarm missing" : "unexpected alarm", cycle_);
    if (rails_checked) {
      if (top_->rail_a != expected) fail("true rail wrong", cycle_);
      if (top_->rail_b_n != !expected) fail("inverted rail wrong", cycle_);
    }
    if (top_->armed != expected_armed(cycle_)) fail("armed wrong", cycle_);
    if (votes_checked) {
      Vote vote = expected_vote(cycle_);
      if (top_->third_alarm != vote.alarm) fail(vote.alarm ? "third alarm missing" : "unexpected third alarm", cycle_);
      if (top_->vote_main != vote.main) fail("vote_main wrong", cycle_);
      if (top_->vote_check != vote.check) fail("vote_check wrong", cycle_);
      if (top_->vote_split != vote.split) fail("vote_split wrong", cycle_);
    }
    if (top_->pair_fault) pair_faults++;
    if (pairs_checked && top_->pair_fault && !expect_pair_fault_next) fail("unexpected pair fault", cycle_);
    if (pairs_checked && !top_->pair_fault && expect_pair_fault_next) fail("pair fault missing", cycle_);
    if (top_->selftest_fault) selftest_faults++;
    if (top_->alarm) {
      alarms++;
      alarm_cycles.push_back(cycle_);
    }
    if (top_->third_alarm) {
      third_alarms++;
      third_alarm_cycles.push_back(cycle_);
    }
    Vote seen;
    seen.alarm = top_->third_alarm;
    seen.main = top_->vote_main;
    seen.check = top_->vote_check;
    seen.split = top_->vote_split;
    votes_seen[cycle_] = seen;
    expect_pair_fault_next = false;
  }

  void clock() {
    top_->clk = 1;
    top_->eval();
    cycle_++;
    // keep a bounded history
    if (cycle_ > 16) {
      uint64_t old = cycle_ - 16;
      main_.erase(old);
      check_.erase(old);
      third_.erase(old);
      prog_.erase(old);
      mask_log_.erase(old);
      third_mask_log_.erase(old);
      triple_log_.erase(old);
      main_d4_flip_.erase(old);
      check_d2_flip_.erase(old);
    }
    if (cycle_ > 64) votes_seen.erase(cycle_ - 64);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcw_lockstep_harness> top_;
  std::mt19937_64 random_;
  std::map<uint64_t, Vec> main_, check_, third_, prog_;
  std::map<uint64_t, bool> mask_log_, third_mask_log_, triple_log_;
  std::map<uint64_t, std::vector<int>> main_d4_flip_, check_d2_flip_;
  uint64_t cycle_ = 0;
  uint64_t release_ = ~0ull;
  bool mask_ = false;
  bool third_mask_ = false;
  bool triple_ = false;
};

void run(Bench &bench, int cycles, const Flips &flips = {}) {
  for (int i = 0; i < cycles; i++) bench.step(flips);
}

// run in lockstep with an optional flip of the checker copy at chosen cycles
void run_clean(Bench &bench, int cycles, std::map<uint64_t, int> flips = {}) {
  Flips all;
  for (auto &flip : flips) all.check[flip.first].push_back(flip.second);
  run(bench, cycles, all);
}

int steps_per_round(const Bench &bench) { return (bench.triple() && kTriple) ? 2 * 3 * kLaneCount : 2 * kLaneCount; }

void wait_boot(Bench &bench) {
  // the boot self-test reads busy in every cycle until it is done
  for (int i = 0; i < 400 && !(bench.top()->selftest_status & kStBootDone); i++) {
    if (!(bench.top()->selftest_status & kStBusy)) fail("self-test not busy before boot done", bench.cycle());
    run_clean(bench, 1);
  }
  if (!(bench.top()->selftest_status & kStBootDone)) fail("boot self-test did not finish", bench.cycle());
}

// self-test state of the next cycle's step, read while the step is issued
struct Issue {
  bool valid = false;
  int side = 0, set = 0, lane = 0;
};

Issue issue_now(Bench &bench) {
  Issue issue;
  auto *root = bench.root();
  issue.valid = root->cw_lockstep_harness__DOT__u_cmp__DOT__u_selftest__DOT__st_issue;
  issue.side = root->cw_lockstep_harness__DOT__u_cmp__DOT__u_selftest__DOT__st_side_q;
  issue.set = root->cw_lockstep_harness__DOT__u_cmp__DOT__u_selftest__DOT__st_set_q;
  issue.lane = root->cw_lockstep_harness__DOT__u_cmp__DOT__u_selftest__DOT__st_lane_q;
  return issue;
}

// reset, arming and boot self-test
void test_reset_and_boot(uint64_t seed, bool triple) {
  Bench bench(seed, false, triple);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(5);
  uint64_t release = bench.cycle();

  // differences in the first two compares fall before the checker leaves reset
  for (int i = 0; i < 2; i++) {
    bench.cycle_with(bench.random_vec(), bench.random_vec(), bench.random_vec());
  }
  run_clean(bench, 2);
  run_clean(bench, 4, {{release + 4, 17}});
  if (bench.alarms != 1) fail("one alarm expected after release", bench.cycle());

  // busy clears in the cycle the boot round ends
  uint64_t busy_end = 0;
  for (int i = 0; i < 400 && !(bench.top()->selftest_status & kStBootDone); i++) {
    run_clean(bench, 1);
    if (!busy_end && !(bench.top()->selftest_status & kStBusy)) busy_end = bench.cycle() - release;
  }
  uint64_t expected_end = (triple && kTriple) ? kBootBusyTriple : kBootBusyLockstep;
  if (busy_end != expected_end) {
    std::printf("boot self-test busy until cycle %llu, expected %llu\n", (unsigned long long)busy_end,
                (unsigned long long)expected_end);
    fail("boot self-test length", bench.cycle());
  }
  uint32_t status = bench.top()->selftest_status;
  if (status & kStFail) fail("boot self-test reported a dead lane", bench.cycle());
  if ((status >> kStPassLsb) != 1) fail("boot pass count is not 1", bench.cycle());
  if (bench.selftest_faults) fail("self-test fault during boot", bench.cycle());
  std::printf("%s boot self-test finished %llu cycles after release\n", triple ? "triple" : "lockstep",
              (unsigned long long)busy_end);

  // no periodic steps: both rails follow the model
  bench.rails_checked = true;
  run_clean(bench, 3);
  run_clean(bench, 100);
  if (bench.top()->selftest_status & kStBusy) fail("self-test busy with period 0", bench.cycle());
}

// every lane, first, last and random bits: alarm exactly at t+4 on both rails
void test_lanes(uint64_t seed, bool triple) {
  Bench bench(seed, false, triple);
  std::mt19937 random(seed);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  run_clean(bench, 6);
  bench.rails_checked = true;
  int expected_alarms = bench.alarms;
  for (const Lane &lane : kLanes) {
    std::vector<int> bits = {0, lane.width - 1, (int)(random() % lane.width), (int)(random() % lane.width)};
    for (int bit : bits) {
      uint64_t t = bench.cycle();
      run_clean(bench, 10, {{t + 2, lane.lsb + bit}});
      expected_alarms++;
    }
    // one flip, then flips in three cycles in a row
    uint64_t t = bench.cycle();
    run_clean(bench, 4, {{t + 2, lane.lsb}});
    run_clean(bench, 8, {{t + 4, lane.lsb + lane.width - 1}, {t + 5, lane.lsb}, {t + 6, lane.lsb}});
    expected_alarms += 4;
  }
  if (bench.alarms != expected_alarms) fail("alarm count differs from the number of flips", bench.cycle());
  std::printf("lanes: %d alarms, %d third-core alarms\n", bench.alarms, bench.third_alarms);
}

// one rail forced against the other is an invalid pair
void test_pair(uint64_t seed) {
  Bench bench(seed, true);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  run_clean(bench, 6);
  for (int side = 0; side < 2; side++) {
    bench.poke = [side](Bench &b) {
      auto *root = b.root();
      if (side == 0)
        root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__0__KET____DOT__cmp_rail_q = 1;
      else
        root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__1__KET____DOT__cmp_rail_q = 0;
      // the alarm follows either rail outside a self-test step
      b.alarm_forced = true;
    };
    run_clean(bench, 1);
    bench.poke = nullptr;
    bench.expect_pair_fault_next = true;
    run_clean(bench, 1);
    run_clean(bench, 20);
  }
  if (bench.pair_faults != 2) fail("two pair faults expected", bench.cycle());
}

// flipped bit of a step from the rounds completed so far, wrapping at the lane's width
int walk_bit(uint32_t status, int lane) { return (int)((status >> kStPassLsb) % (uint32_t)kLanes[lane].width); }

// a real difference in the copy that a step's compare sees in the next cycle: the checker input
// for the main set, the vote delay copy for the vote sets
void real_flip_at_step(Bench &bench, Flips &flips, const Issue &issue, int bit) {
  if (issue.set == kSetMain)
    flips.check[bench.cycle() + 1].push_back(bit);
  else
    bench.flip_vote_copy(issue.set, bit);
}

// periodic steps with a real mismatch in the same compare, the next one and the
// one after; the alarm keeps its latency and the pair stays valid
void test_periodic(uint64_t seed, bool triple) {
  Bench bench(seed, false, triple);
  std::mt19937 random(seed + 7);
  bench.set_period(24);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  uint32_t passes_before = bench.top()->selftest_status >> kStPassLsb;
  int steps = 0;
  int with_mismatch = 0;
  int vote_steps = 0;
  Flips flips;
  bench.poke = [&](Bench &b) {
    Issue issue = issue_now(b);
    if (!issue.valid) return;
    steps++;
    if (issue.set != kSetMain) vote_steps++;
    uint64_t now = b.cycle();
    const Lane &lane = kLanes[issue.lane];
    auto &real = issue.set == kSetMain ? flips.check : flips.third;
    int choice = random() % 5;
    if (choice == 1) {
      // the same bit of the same lane as the injection
      real_flip_at_step(b, flips, issue, lane.lsb + walk_bit(b.top()->selftest_status, issue.lane));
    } else if (choice == 2) {
      real[now + 1].push_back(kLanes[(issue.lane + 3) % kLaneCount].lsb);
    } else if (choice == 3) {
      real[now + 2].push_back(lane.lsb);
    } else if (choice == 4) {
      real[now + 3].push_back(lane.lsb + lane.width - 1);
    }
    if (choice) with_mismatch++;
  };
  for (int i = 0; i < 24 * steps_per_round(bench) * 6; i++) run(bench, 1, flips);
  bench.poke = nullptr;
  run_clean(bench, 10);
  uint32_t status = bench.top()->selftest_status;
  uint32_t passes = (status >> kStPassLsb) - passes_before;
#ifdef CW_NO_PERIODIC_SELFTEST
  // only the boot self-test exists in this build
  std::printf("periodic: %d steps issued after boot\n", steps);
  if (steps != 0 || passes != 0) fail("periodic step in a build without it", bench.cycle());
  return;
#endif
  std::printf("periodic%s: %d steps issued (%d on vote lanes), %d with a real mismatch, %u passes, %d alarms, "
              "%d third-core alarms\n",
              triple ? " triple" : "", steps, vote_steps, with_mismatch, passes, bench.alarms, bench.third_alarms);
  if (passes < 3) fail("periodic self-test made too few passes", bench.cycle());
  if (status & kStFail) fail("periodic self-test reported a dead lane", bench.cycle());
  if (bench.selftest_faults) fail("self-test fault with a working comparator", bench.cycle());
  if (with_mismatch == 0) fail("no step met a real mismatch", bench.cycle());
  if ((triple && kTriple) != (vote_steps > 0)) fail("vote lanes stepped only in triple-core mode", bench.cycle());
}

// a lane held at zero in one comparator fails its step
void test_dead_lane(uint64_t seed, int side, int set, int lane) {
  Bench bench(seed, true, set != kSetMain);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.poke = [side, set, lane](Bench &b) {
    auto *root = b.root();
    if (set == kSetMain) {
#define CW_LANE_FLOP(s, name) root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__##s##__KET____DOT__u_lane_##name##__DOT__lane_mismatch_q
      CData *flops[2][kLaneCount] = {
          {&CW_LANE_FLOP(0, fetch), &CW_LANE_FLOP(0, data), &CW_LANE_FLOP(0, dev), &CW_LANE_FLOP(0, retire),
           &CW_LANE_FLOP(0, sig), &CW_LANE_FLOP(0, ckpt), &CW_LANE_FLOP(0, status)},
          {&CW_LANE_FLOP(1, fetch), &CW_LANE_FLOP(1, data), &CW_LANE_FLOP(1, dev), &CW_LANE_FLOP(1, retire),
           &CW_LANE_FLOP(1, sig), &CW_LANE_FLOP(1, ckpt), &CW_LANE_FLOP(1, status)},
      };
#undef CW_LANE_FLOP
      *flops[side][lane] = 0;
      root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_lane_q &= ~(1u << (side * kLaneCount + lane));
    }
#if CW_HARNESS_TRIPLE
    else {
#define CW_VOTE(s, name) root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__##s##__KET____DOT__g_vote__DOT__##name
#define CW_VOTE_FLOP(s, l, name) \
  CW_VOTE(s, g_lane__BRA__##l##__KET____DOT__u_lane_third_##name##__DOT__lane_mismatch_q)
#define CW_VOTE_FLOPS(s, name)                                                                         \
  {                                                                                                   \
    &CW_VOTE_FLOP(s, 0, name), &CW_VOTE_FLOP(s, 1, name), &CW_VOTE_FLOP(s, 2, name),                  \
        &CW_VOTE_FLOP(s, 3, name), &CW_VOTE_FLOP(s, 4, name), &CW_VOTE_FLOP(s, 5, name),              \
        &CW_VOTE_FLOP(s, 6, name)                                                                     \
  }
      CData *flops[2][2][kLaneCount] = {{CW_VOTE_FLOPS(0, check), CW_VOTE_FLOPS(0, main)},
                                        {CW_VOTE_FLOPS(1, check), CW_VOTE_FLOPS(1, main)}};
      CData *vectors[2][2] = {{&CW_VOTE(0, vote_check_lane_q), &CW_VOTE(0, vote_main_lane_q)},
                              {&CW_VOTE(1, vote_check_lane_q), &CW_VOTE(1, vote_main_lane_q)}};
#undef CW_VOTE_FLOPS
#undef CW_VOTE_FLOP
#undef CW_VOTE
      *flops[side][set - 1][lane] = 0;
      *vectors[side][set - 1] &= ~(1u << lane);
    }
#endif
    root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_lane_all &=
        ~(1ull << (side * kSets * kLaneCount + set * kLaneCount + lane));
  };
  bench.reset(3);
  for (int i = 0; i < 400 && !(bench.top()->selftest_status & kStBootDone); i++) run_clean(bench, 1);
  run_clean(bench, 4);
  uint32_t status = bench.top()->selftest_status;
  if (!(status & kStBootDone)) fail("boot self-test did not finish with a dead lane", bench.cycle());
  if (bench.selftest_faults != 1) {
    std::printf("side %d set %d lane %d: %d self-test faults\n", side, set, lane, bench.selftest_faults);
    fail("dead lane not reported exactly once", bench.cycle());
  }
  if (!(status & kStFail)) fail("status fail bit not set", bench.cycle());
  if ((int)((status >> kStFailLaneLsb) & 7) != lane) fail("status names the wrong lane", bench.cycle());
  if ((int)((status >> kStFailSide) & 1) != side) fail("status names the wrong comparator", bench.cycle());
  if ((int)((status >> kStFailSetLsb) & 3) != set) fail("status names the wrong compare set", bench.cycle());
}

#if CW_HARNESS_TRIPLE
// A vote result flop stuck at agreement fails every step of its set on its comparator, because a
// vote step must also drop the agreement that its set reports. It also breaks the pair while the
// vote compares are not armed, where both comparators report no agreement.
void test_stuck_result(uint64_t seed, int side, int set) {
  Bench bench(seed, true, true);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.pairs_checked = false;
  int result = set == kSetThirdCheck ? 2 : 1;
  bench.poke = [side, result](Bench &b) {
    auto *root = b.root();
    if (side == 0)
      root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__0__KET____DOT__g_vote__DOT__vote_q |= 1u << result;
    else
      root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__1__KET____DOT__g_vote__DOT__vote_q &= ~(1u << result);
  };
  bench.reset(3);
  for (int i = 0; i < 400 && !(bench.top()->selftest_status & kStBootDone); i++) run_clean(bench, 1);
  run_clean(bench, 4);
  uint32_t status = bench.top()->selftest_status;
  if (bench.selftest_faults != kLaneCount) {
    std::printf("side %d set %d stuck result: %d self-test faults\n", side, set, bench.selftest_faults);
    fail("stuck vote result not reported on every lane of its set", bench.cycle());
  }
  if (!(status & kStFail) || (int)((status >> kStFailSide) & 1) != side || (int)((status >> kStFailSetLsb) & 3) != set ||
      (int)((status >> kStFailLaneLsb) & 7) != 0)
    fail("status does not name the first lane of the stuck result", bench.cycle());
  if (!bench.pair_faults) fail("stuck vote result not seen by the pair check before arming", bench.cycle());
}
#endif

// steps follow each other exactly one period apart in a clean run
void test_period(uint64_t seed, uint32_t period) {
  Bench bench(seed);
  bench.set_period(period);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  std::vector<uint64_t> issued;
  for (int i = 0; i < (int)period * 40; i++) {
    auto *root = bench.root();
    if (root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_inject_a | root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_inject_b)
      issued.push_back(bench.cycle());
    run_clean(bench, 1);
  }
#ifdef CW_NO_PERIODIC_SELFTEST
  if (!issued.empty()) fail("periodic step in a build without it", bench.cycle());
  return;
#endif
  if (issued.size() < 20) fail("too few periodic steps", bench.cycle());
  for (size_t i = 1; i < issued.size(); i++) {
    if (issued[i] - issued[i - 1] != period) {
      std::printf("period %u: steps in cycles %llu and %llu\n", period, (unsigned long long)issued[i - 1],
                  (unsigned long long)issued[i]);
      fail("periodic steps not one period apart", bench.cycle());
      break;
    }
  }
  std::printf("period %u: %zu steps\n", period, issued.size());
}

// the first attempt of every step meets a real flip of the bit the step should flip, so the
// two cancel and the rail under test stays quiet; the step is void and runs again clean
void test_walk(uint64_t seed, bool triple) {
  Bench bench(seed, false, triple);
  bench.set_period(4);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  constexpr uint32_t kRounds = 310;
  Flips flips;
  std::map<uint64_t, Issue> quiet;
  int last_key = -1;
  int cancelled = 0;
  bench.poke = [&](Bench &b) {
    uint64_t now = b.cycle();
    auto check = quiet.find(now);
    if (check != quiet.end()) {
      auto *root = b.root();
      uint32_t vote_a = root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_vote_side & 0xf;
      uint32_t vote_b_n = root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_vote_side >> 4;
      bool fired;
      if (check->second.set == kSetMain)
        fired = check->second.side ? !b.top()->rail_b_n : b.top()->rail_a;
      else
        fired = check->second.side ? !(vote_b_n & 1) : (vote_a & 1);
      if (fired) fail("rail under test fired, so the flipped bit is not the expected one", now);
      quiet.erase(check);
    }
    Issue issue = issue_now(b);
    if (!issue.valid) return;
    uint32_t status = b.top()->selftest_status;
    int key = (int)((((status >> kStPassLsb) * 2 + issue.side) * 3 + issue.set) * kLaneCount + issue.lane);
    if (key == last_key) return;
    real_flip_at_step(b, flips, issue, kLanes[issue.lane].lsb + walk_bit(status, issue.lane));
    quiet[now + 3] = issue;
    last_key = key;
    cancelled++;
  };
  for (int i = 0; i < 400000 && (bench.top()->selftest_status >> kStPassLsb) < kRounds; i++) run(bench, 1, flips);
  bench.poke = nullptr;
  uint32_t status = bench.top()->selftest_status;
  if ((status >> kStPassLsb) < kRounds) fail("walk did not complete its rounds", bench.cycle());
  if (status & kStFail) fail("walk reported a dead lane", bench.cycle());
  if (bench.selftest_faults) fail("self-test fault during the walk", bench.cycle());
  std::printf("walk%s: %u rounds, %d steps met their own bit\n", triple ? " triple" : "", status >> kStPassLsb,
              cancelled);
}

// mask: no alarm for compares under the mask or in the refill after it
void test_mask(uint64_t seed, bool triple) {
  Bench bench(seed, false, triple);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  run_clean(bench, 6);
  bench.rails_checked = true;
  for (int offset = -2; offset <= 8; offset++) {
    uint64_t start = bench.cycle() + 4;
    std::map<uint64_t, int> flips;
    flips[start + 3 + offset] = 40;
    for (int i = 0; i < 16; i++) {
      uint64_t now = bench.cycle();
      bench.set_mask(now >= start && now < start + 3);
      run_clean(bench, 1, flips);
    }
  }
}

#if CW_HARNESS_TRIPLE

int lane_bit(std::mt19937 &random, int lane) { return kLanes[lane].lsb + (int)(random() % kLanes[lane].width); }

// the vote, lane by lane: the third core equal to the main core, to the checker, to neither, and
// lanes split between the two; each case also checked against the cycle that the specification
// gives, two cycles after the main/checker alarm of the same program cycle
void test_vote_lanes(uint64_t seed) {
  Bench bench(seed, false, true);
  std::mt19937 random(seed + 11);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  bench.rails_checked = true;
  run(bench, 8);
  int cases = 0;

  // one program cycle p, driven by the main core at p, the checker at p+2, the third core at p+4
  auto check_case = [&](const char *name, const Flips &flips, uint64_t p, bool main_alarm, bool third_alarm,
                        bool vote_main, bool vote_check, bool vote_split) {
    run(bench, (int)(p + 12 - bench.cycle()), flips);
    bool seen_main = std::count(bench.alarm_cycles.begin(), bench.alarm_cycles.end(), p + 4) > 0;
    if (seen_main != main_alarm) {
      std::printf("%s: main/checker alarm in cycle p+4 %s\n", name, seen_main ? "raised" : "missing");
      fail("main/checker alarm wrong", bench.cycle());
    }
    auto vote = bench.votes_seen.find(p + 6);
    if (vote == bench.votes_seen.end() || vote->second.alarm != third_alarm || vote->second.main != vote_main ||
        vote->second.check != vote_check || vote->second.split != vote_split) {
      std::printf("%s: vote in cycle p+6 wrong\n", name);
      fail("vote wrong", bench.cycle());
    }
    for (uint64_t c = p; c < p + 12; c++) {
      auto other = bench.votes_seen.find(c);
      if (c != p + 6 && other != bench.votes_seen.end() &&
          (other->second.alarm || !other->second.main || !other->second.check)) {
        std::printf("%s: vote disturbed in cycle p+%llu\n", name, (unsigned long long)(c - p));
        fail("vote outside its cycle", bench.cycle());
      }
    }
    cases++;
  };

  for (int lane = 0; lane < kLaneCount; lane++) {
    int other = (lane + 2) % kLaneCount;
    int bit = lane_bit(random, lane);
    int other_bit = lane_bit(random, other);
    uint64_t p;
    Flips flips;

    // checker diverges: the third core agrees with the main core
    p = bench.cycle() + 2;
    flips = {};
    flips.check[p + 2].push_back(bit);
    check_case("third equals main", flips, p, true, true, true, false, false);

    // main core diverges: the third core agrees with the checker
    p = bench.cycle() + 2;
    flips = {};
    flips.main[p].push_back(bit);
    check_case("third equals checker", flips, p, true, true, false, true, false);

    // third core diverges alone
    p = bench.cycle() + 2;
    flips = {};
    flips.third[p + 4].push_back(bit);
    check_case("third equals neither", flips, p, false, true, false, false, false);

    // main and checker diverge on the same bit: the third core agrees with neither
    p = bench.cycle() + 2;
    flips = {};
    flips.main[p].push_back(bit);
    flips.check[p + 2].push_back(bit);
    flips.check[p + 2].push_back(bit == kLanes[lane].lsb ? bit + 1 : bit - 1);
    check_case("main and checker both wrong", flips, p, true, true, false, false, false);

    // main wrong in one lane, checker in another: every lane agrees with one of the two
    p = bench.cycle() + 2;
    flips = {};
    flips.main[p].push_back(bit);
    flips.check[p + 2].push_back(other_bit);
    check_case("split lanes", flips, p, true, true, false, false, true);

    // third core wrong in the lane where main and checker differ: that lane agrees with neither
    p = bench.cycle() + 2;
    flips = {};
    flips.main[p].push_back(bit);
    flips.check[p + 2].push_back(other_bit);
    flips.third[p + 4].push_back(bit == kLanes[lane].lsb ? bit + 1 : bit - 1);
    check_case("split with a lane of neither", flips, p, true, true, false, false, false);
  }
  std::printf("vote lanes: %d cases\n", cases);
}

// third-core alarm exactly two cycles after the third core drives a divergent value, the
// main/checker alarm still exactly four after the main core drives one
void test_third_timing(uint64_t seed) {
  Bench bench(seed, false, true);
  std::mt19937 random(seed + 5);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  bench.rails_checked = true;
  run(bench, 8);
  int checked = 0;
  for (int i = 0; i < 200; i++) {
    int lane = random() % kLaneCount;
    int bit = lane_bit(random, lane);
    Flips flips;
    uint64_t drive = bench.cycle() + 1 + random() % 3;
    bool third = random() % 2;
    if (third)
      flips.third[drive].push_back(bit);
    else
      flips.main[drive].push_back(bit);
    size_t alarms_before = bench.alarm_cycles.size();
    size_t third_before = bench.third_alarm_cycles.size();
    run(bench, (int)(drive + 10 - bench.cycle()), flips);
    std::vector<uint64_t> main_seen(bench.alarm_cycles.begin() + alarms_before, bench.alarm_cycles.end());
    std::vector<uint64_t> third_seen(bench.third_alarm_cycles.begin() + third_before, bench.third_alarm_cycles.end());
    if (third) {
      // the third core drove the divergent value in cycle drive
      if (!main_seen.empty()) fail("third-core divergence raised the main/checker alarm", bench.cycle());
      if (third_seen.size() != 1 || third_seen[0] != drive + 2) fail("third-core alarm not exactly 2 cycles after", bench.cycle());
    } else {
      // the main core drove it in cycle drive; the third core meets it in drive+4
      if (main_seen.size() != 1 || main_seen[0] != drive + 4) fail("main/checker alarm not exactly 4 cycles after", bench.cycle());
      if (third_seen.size() != 1 || third_seen[0] != drive + 6) fail("vote of a main divergence not in cycle t+6", bench.cycle());
    }
    checked++;
  }
  std::printf("third timing: %d divergences\n", checked);
}

// a disagreement of comparators A and B on any vote result is a pair fault
void test_vote_pair(uint64_t seed) {
  Bench bench(seed, true, true);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  bench.rails_checked = true;
  run(bench, 8);
  int expected = 0;
  for (int side = 0; side < 2; side++) {
    for (int result = 0; result < 4; result++) {
      bench.poke = [side, result](Bench &b) {
        auto *root = b.root();
        if (side == 0)
          root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__0__KET____DOT__g_vote__DOT__vote_q ^= 1u << result;
        else
          root->cw_lockstep_harness__DOT__u_cmp__DOT__g_side__BRA__1__KET____DOT__g_vote__DOT__vote_q ^= 1u << result;
      };
      bench.votes_checked = false;
      run(bench, 1);
      bench.poke = nullptr;
      bench.expect_pair_fault_next = true;
      run(bench, 1);
      bench.votes_checked = true;
      run(bench, 10);
      expected++;
    }
  }
  if (bench.pair_faults != expected) fail("one pair fault per disagreeing vote result expected", bench.cycle());
  std::printf("vote pair: %d pair faults\n", bench.pair_faults);
}

// third mask: disarms the vote compares and the third alarm, which re-arm from the fourth cycle
// after the mask falls; the main/checker compare is not affected
void test_third_mask(uint64_t seed) {
  Bench bench(seed, false, true);
  std::mt19937 random(seed + 3);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  bench.rails_checked = true;
  run(bench, 8);
  for (int offset = -3; offset <= 10; offset++) {
    uint64_t start = bench.cycle() + 4;
    Flips flips;
    flips.third[start + 3 + offset].push_back(lane_bit(random, random() % kLaneCount));
    flips.main[start + offset].push_back(lane_bit(random, random() % kLaneCount));
    for (int i = 0; i < 20; i++) {
      uint64_t now = bench.cycle();
      bench.set_third_mask(now >= start && now < start + 3);
      run(bench, 1, flips);
    }
  }
  // the explicit re-arm cycle: a divergence in the fourth compare after the mask falls is seen
  uint64_t start = bench.cycle() + 2;
  uint64_t fall = start + 3;
  Flips flips;
  flips.third[fall + 3].push_back(kLanes[0].lsb);
  flips.third[fall + 4].push_back(kLanes[0].lsb);
  for (int i = 0; i < 16; i++) {
    uint64_t now = bench.cycle();
    bench.set_third_mask(now >= start && now < fall);
    run(bench, 1, flips);
  }
  bool third_seen = std::count(bench.third_alarm_cycles.begin(), bench.third_alarm_cycles.end(), fall + 6) > 0;
  bool early_seen = std::count(bench.third_alarm_cycles.begin(), bench.third_alarm_cycles.end(), fall + 5) > 0;
  if (!third_seen || early_seen) fail("vote compares not re-armed in the fourth cycle after the mask", bench.cycle());
}

// outside triple-core mode the third core may drive anything: no third alarm, no vote
void test_not_triple(uint64_t seed) {
  Bench bench(seed, false, false);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  bench.rails_checked = true;
  run(bench, 200);
  if (bench.third_alarms) fail("third-core alarm outside triple-core mode", bench.cycle());
}

// setting the mode after the boot round starts the boot round again over all 42 steps
void test_mode_change(uint64_t seed) {
  Bench bench(seed, false, false);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  run(bench, 10);
  uint64_t set_cycle = bench.cycle();
  bench.set_triple(true);
  run(bench, 2);
  if (bench.top()->selftest_status & kStBootDone) fail("boot round not started again by the mode change", bench.cycle());
  int vote_steps = 0;
  bench.poke = [&](Bench &b) {
    Issue issue = issue_now(b);
    if (issue.valid && issue.set != kSetMain) vote_steps++;
  };
  for (int i = 0; i < 400 && !(bench.top()->selftest_status & kStBootDone); i++) run(bench, 1);
  bench.poke = nullptr;
  uint32_t status = bench.top()->selftest_status;
  if (!(status & kStBootDone)) fail("boot round after the mode change did not finish", bench.cycle());
  if ((status >> kStPassLsb) != 2) fail("pass count after two boot rounds is not 2", bench.cycle());
  if (vote_steps != 28) fail("boot round after the mode change did not step the 28 vote lanes", bench.cycle());
  if (status & kStFail) fail("dead lane after the mode change", bench.cycle());
  std::printf("mode change: boot round again in %llu cycles\n", (unsigned long long)(bench.cycle() - set_cycle));
}

#endif

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  test_reset_and_boot(seed, false);
  test_lanes(seed, false);
  test_pair(seed);
  test_periodic(seed, false);
  for (int side = 0; side < 2; side++)
    for (int lane = 0; lane < kLaneCount; lane++) test_dead_lane(seed + lane, side, kSetMain, lane);
  test_mask(seed, false);
  test_period(seed, 24);
  test_period(seed, 5);
  test_period(seed, 4);
#ifndef CW_NO_PERIODIC_SELFTEST
  test_walk(seed, false);
#endif
#if CW_HARNESS_TRIPLE
  test_reset_and_boot(seed, true);
  test_lanes(seed, true);
  test_vote_lanes(seed);
  test_third_timing(seed);
  test_vote_pair(seed);
  test_third_mask(seed);
  test_not_triple(seed);
  test_mode_change(seed);
  test_periodic(seed, true);
  test_mask(seed, true);
  for (int side = 0; side < 2; side++)
    for (int set = 1; set < kSets; set++)
      for (int lane = 0; lane < kLaneCount; lane++) test_dead_lane(seed + lane, side, set, lane);
  for (int side = 0; side < 2; side++)
    for (int set = 1; set < kSets; set++) test_stuck_result(seed + set, side, set);
#ifndef CW_NO_PERIODIC_SELFTEST
  test_walk(seed, true);
#endif
#else
  test_reset_and_boot(seed, true);
#endif
  std::printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
