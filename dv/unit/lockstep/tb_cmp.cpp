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

// SELFTEST_STATUS fields
constexpr uint32_t kStBootDone = 1u << 0;
constexpr uint32_t kStFail = 1u << 1;
constexpr uint32_t kStBusy = 1u << 2;
constexpr int kStFailLaneLsb = 4;
constexpr int kStFailSide = 7;
constexpr int kStPassLsb = 16;

using Vec = std::vector<uint32_t>;

int failures = 0;

void fail(const char *what, uint64_t cycle) {
  if (failures < 40) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what);
  failures++;
}

class Bench {
 public:
  explicit Bench(uint64_t seed, bool forcing = false) : random_(seed) {
    context_.reset(new VerilatedContext);
    // forced rails and lanes break the bound checker's rules on purpose
    context_->assertOn(!forcing);
    top_.reset(new Vcw_lockstep_harness(context_.get()));
  }

  Vcw_lockstep_harness *top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }

  Vec random_vec() {
    Vec value(kWords);
    for (auto &word : value) word = (uint32_t)random_();
    value[kWords - 1] &= (1u << (kTotalBits - 32 * (kWords - 1))) - 1;
    return value;
  }

  static void flip(Vec &value, int bit) { value[bit / 32] ^= 1u << (bit % 32); }

  // apply reset for a few cycles; the first cycle after it is the release cycle
  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      drive(random_vec(), random_vec());
      clock();
    }
    top_->rst_n = 1;
    release_ = cycle_;
  }

  void set_mask(bool mask) { mask_ = mask; }
  void set_period(uint32_t period) { top_->selftest_period = period; }

  // the checker copy of a main value lags it by the skew
  Vec check_for(uint64_t cycle) {
    if (cycle < 2 || main_.count(cycle - 2) == 0) return Vec(kWords, 0);
    return main_[cycle - 2];
  }

  // one cycle: inputs for this cycle, optional poke of internal state, compare
  // outputs with the model, clock edge
  void cycle_with(const Vec &main, const Vec &check) {
    drive(main, check);
    if (poke) {
      poke(*this);
      top_->eval();
    }
    check_outputs();
    clock();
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

  bool rails_checked = true;
  bool expect_pair_fault_next = false;
  bool alarm_forced = false;
  int selftest_faults = 0;
  int pair_faults = 0;
  int alarms = 0;

 private:
  bool masked_at(uint64_t cycle) const {
    if (cycle < release_) return true;
    auto mask = mask_log_.find(cycle);
    return mask != mask_log_.end() && mask->second;
  }

  // a compare in cycle c counts when the mask was low from c-2 to c+1 and the
  // checker had left reset, i.e. c is at least two cycles after release
  bool compare_valid(uint64_t compare) const {
    if (compare < 2) return false;
    for (uint64_t k = compare - 2; k <= compare + 1; k++)
      if (masked_at(k)) return false;
    return true;
  }

  void drive(const Vec &main, const Vec &check) {
    for (int i = 0; i < kWords; i++) {
      top_->main_out[i] = main[i];
      top_->check_out[i] = check[i];
    }
    top_->mask = mask_;
    main_[cycle_] = main;
    check_[cycle_] = check;
    mask_log_[cycle_] = mask_;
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
    if (top_->pair_fault) pair_faults++;
    if (top_->pair_fault && !expect_pair_fault_next) fail("unexpected pair fault", cycle_);
    if (!top_->pair_fault && expect_pair_fault_next) fail("pair fault missing", cycle_);
    if (top_->selftest_fault) selftest_faults++;
    if (top_->alarm) alarms++;
    expect_pair_fault_next = false;
  }

  void clock() {
    top_->clk = 1;
    top_->eval();
    cycle_++;
    // keep a bounded history
    if (cycle_ > 16) {
      main_.erase(cycle_ - 16);
      check_.erase(cycle_ - 16);
      mask_log_.erase(cycle_ - 16);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcw_lockstep_harness> top_;
  std::mt19937_64 random_;
  std::map<uint64_t, Vec> main_, check_;
  std::map<uint64_t, bool> mask_log_;
  uint64_t cycle_ = 0;
  uint64_t release_ = ~0ull;
  bool mask_ = false;
};

// run in lockstep with an optional flip of the checker copy at chosen cycles
void run_clean(Bench &bench, int cycles, std::map<uint64_t, int> flips = {}) {
  for (int i = 0; i < cycles; i++) {
    Vec main = bench.random_vec();
    Vec check = bench.check_for(bench.cycle());
    auto flip = flips.find(bench.cycle());
    if (flip != flips.end()) Bench::flip(check, flip->second);
    bench.cycle_with(main, check);
  }
}

void wait_boot(Bench &bench) {
  // the boot self-test reads busy in every cycle until it is done
  for (int i = 0; i < 200 && !(bench.top()->selftest_status & kStBootDone); i++) {
    if (!(bench.top()->selftest_status & kStBusy)) fail("self-test not busy before boot done", bench.cycle());
    run_clean(bench, 1);
  }
  if (!(bench.top()->selftest_status & kStBootDone)) fail("boot self-test did not finish", bench.cycle());
}

// reset, arming and boot self-test
void test_reset_and_boot(uint64_t seed) {
  Bench bench(seed);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.reset(5);
  uint64_t release = bench.cycle();

  // differences in the first two compares fall before the checker leaves reset
  for (int i = 0; i < 2; i++) {
    bench.cycle_with(bench.random_vec(), bench.random_vec());
  }
  run_clean(bench, 2);
  run_clean(bench, 4, {{release + 4, 17}});
  if (bench.alarms != 1) fail("one alarm expected after release", bench.cycle());

  wait_boot(bench);
  uint64_t boot_cycles = bench.cycle() - release;
  uint32_t status = bench.top()->selftest_status;
  if (status & kStFail) fail("boot self-test reported a dead lane", bench.cycle());
  if ((status >> kStPassLsb) != 1) fail("boot pass count is not 1", bench.cycle());
  if (bench.selftest_faults) fail("self-test fault during boot", bench.cycle());
  std::printf("boot self-test finished %llu cycles after release\n", (unsigned long long)boot_cycles);

  // no periodic steps: both rails follow the model
  bench.rails_checked = true;
  run_clean(bench, 3);
  run_clean(bench, 100);
  if (bench.top()->selftest_status & kStBusy) fail("self-test busy with period 0", bench.cycle());
}

// every lane, first, last and random bits: alarm exactly at t+4 on both rails
void test_lanes(uint64_t seed) {
  Bench bench(seed);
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
  std::printf("lanes: %d alarms\n", bench.alarms);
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

// periodic steps with a real mismatch in the same compare, the next one and the
// one after; the alarm keeps its latency and the pair stays valid
void test_periodic(uint64_t seed) {
  Bench bench(seed);
  std::mt19937 random(seed + 7);
  bench.set_period(24);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  uint32_t passes_before = bench.top()->selftest_status >> kStPassLsb;
  int steps = 0;
  int with_mismatch = 0;
  std::map<uint64_t, int> flips;
  for (int i = 0; i < 24 * 14 * 6; i++) {
    auto *root = bench.root();
    uint32_t inject_a = root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_inject_a;
    uint32_t inject_b = root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_inject_b;
    if (inject_a | inject_b) {
      steps++;
      int lane = __builtin_ctz(inject_a | inject_b);
      int choice = random() % 5;
      uint64_t now = bench.cycle();
      if (choice == 1) {
        // the same bit of the same lane as the injection
        flips[now] = kLanes[lane].lsb + walk_bit(bench.top()->selftest_status, lane);
      } else if (choice == 2) {
        flips[now] = kLanes[(lane + 3) % kLaneCount].lsb;
      } else if (choice == 3) {
        flips[now + 1] = kLanes[lane].lsb;
      } else if (choice == 4) {
        flips[now + 2] = kLanes[lane].lsb + kLanes[lane].width - 1;
      }
      if (choice) with_mismatch++;
    }
    run_clean(bench, 1, flips);
  }
  run_clean(bench, 10);
  uint32_t status = bench.top()->selftest_status;
  uint32_t passes = (status >> kStPassLsb) - passes_before;
#ifdef CW_NO_PERIODIC_SELFTEST
  // only the boot self-test exists in this build
  std::printf("periodic: %d steps issued after boot\n", steps);
  if (steps != 0 || passes != 0) fail("periodic step in a build without it", bench.cycle());
  return;
#endif
  std::printf("periodic: %d steps issued, %d with a real mismatch, %u passes, %d alarms\n", steps,
              with_mismatch, passes, bench.alarms);
  if (passes < 3) fail("periodic self-test made too few passes", bench.cycle());
  if (status & kStFail) fail("periodic self-test reported a dead lane", bench.cycle());
  if (bench.selftest_faults) fail("self-test fault with a working comparator", bench.cycle());
  if (with_mismatch == 0) fail("no step met a real mismatch", bench.cycle());
}

// a lane held at zero in one comparator fails its step
void test_dead_lane(uint64_t seed, int side, int lane) {
  Bench bench(seed, true);
  bench.set_period(0);
  bench.rails_checked = false;
  bench.poke = [side, lane](Bench &b) {
    auto *root = b.root();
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
  };
  bench.reset(3);
  for (int i = 0; i < 200 && !(bench.top()->selftest_status & kStBootDone); i++) run_clean(bench, 1);
  run_clean(bench, 4);
  uint32_t status = bench.top()->selftest_status;
  if (!(status & kStBootDone)) fail("boot self-test did not finish with a dead lane", bench.cycle());
  if (bench.selftest_faults != 1) {
    std::printf("side %d lane %d: %d self-test faults\n", side, lane, bench.selftest_faults);
    fail("dead lane not reported exactly once", bench.cycle());
  }
  if (!(status & kStFail)) fail("status fail bit not set", bench.cycle());
  if ((int)((status >> kStFailLaneLsb) & 7) != lane) fail("status names the wrong lane", bench.cycle());
  if ((int)((status >> kStFailSide) & 1) != side) fail("status names the wrong comparator", bench.cycle());
}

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
void test_walk(uint64_t seed) {
  Bench bench(seed);
  bench.set_period(4);
  bench.rails_checked = false;
  bench.reset(3);
  wait_boot(bench);
  constexpr uint32_t kRounds = 310;
  std::map<uint64_t, int> flips;
  std::map<uint64_t, int> quiet_side;
  int last_key = -1;
  int cancelled = 0;
  for (int i = 0; i < 200000 && (bench.top()->selftest_status >> kStPassLsb) < kRounds; i++) {
    auto *root = bench.root();
    uint64_t now = bench.cycle();
    auto quiet = quiet_side.find(now);
    if (quiet != quiet_side.end()) {
      bool fired = quiet->second ? !bench.top()->rail_b_n : bench.top()->rail_a;
      if (fired) {
        fail("rail under test fired, so the flipped bit is not the expected one", now);
      }
      quiet_side.erase(quiet);
    }
    uint32_t inject_a = root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_inject_a;
    uint32_t inject_b = root->cw_lockstep_harness__DOT__u_cmp__DOT__cmp_inject_b;
    if (inject_a | inject_b) {
      uint32_t status = bench.top()->selftest_status;
      int side = inject_b ? 1 : 0;
      int lane = __builtin_ctz(inject_a | inject_b);
      int key = (int)(((status >> kStPassLsb) * 2 + side) * kLaneCount + lane);
      if (key != last_key) {
        flips[now] = kLanes[lane].lsb + walk_bit(status, lane);
        quiet_side[now + 2] = side;
        last_key = key;
        cancelled++;
      }
    }
    run_clean(bench, 1, flips);
  }
  uint32_t status = bench.top()->selftest_status;
  if ((status >> kStPassLsb) < kRounds) fail("walk did not complete its rounds", bench.cycle());
  if (status & kStFail) fail("walk reported a dead lane", bench.cycle());
  if (bench.selftest_faults) fail("self-test fault during the walk", bench.cycle());
  std::printf("walk: %u rounds, %d steps met their own bit\n", status >> kStPassLsb, cancelled);
}

// mask: no alarm for compares under the mask or in the refill after it
void test_mask(uint64_t seed) {
  Bench bench(seed);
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

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  test_reset_and_boot(seed);
  test_lanes(seed);
  test_pair(seed);
  test_periodic(seed);
  for (int side = 0; side < 2; side++)
    for (int lane = 0; lane < kLaneCount; lane++) test_dead_lane(seed + lane, side, lane);
  test_mask(seed);
  test_period(seed, 24);
  test_period(seed, 5);
  test_period(seed, 4);
#ifndef CW_NO_PERIODIC_SELFTEST
  test_walk(seed);
#endif
  std::printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
