#include "safety_bench.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);

namespace {

constexpr uint32_t kRunning = 1u << 1;  // STATUS.RUN

// resets driven from a monitor land at an exact cycle, also in the middle of an apb burst
struct ResetPlan {
  uint64_t assert_at = 0;
  uint64_t release_at = 0;
  bool power_on = false;
};

void drive_resets(Bench &bench, std::shared_ptr<ResetPlan> plan) {
  bench.monitors.push_back([&bench, plan] {
    if (plan->assert_at && bench.cycle() == plan->assert_at) {
      plan->assert_at = 0;
      if (plan->power_on)
        bench.por_assert();
      else
        bench.rst_assert();
    }
    if (plan->release_at && bench.cycle() == plan->release_at) {
      plan->release_at = 0;
      if (plan->power_on)
        bench.por_release();
      else
        bench.rst_release();
    }
  });
}

// apb_pready and the safety outputs stay low while por_n is low
void watch_power_on(Bench &bench) {
  auto reported = std::make_shared<bool>(false);
  bench.monitors.push_back([&bench, reported] {
    Vcw_dcls_top *t = bench.top();
    if (*reported || t->por_n) return;
    const char *what = nullptr;
    if (t->apb_pready)
      what = "apb_pready";
    else if (t->safe_state || t->fault_irq || t->err_pin)
      what = "a safety output";
    if (!what) return;
    *reported = true;
    fail("%s high in cycle %lu while por_n is low", what, bench.cycle());
  });
}

// cycle in which the last apb transfer completed
void watch_completion(Bench &bench, std::shared_ptr<uint64_t> done) {
  bench.monitors.push_back([&bench, done] {
    Vcw_dcls_top *t = bench.top();
    if (t->apb_psel && t->apb_penable && t->apb_pready) *done = bench.cycle();
  });
}

void wait_traffic(Bench &bench) {
  uint64_t from = bench.cycle();
  bench.run_until(
      [&] { return bench.cycle() > from + 300 && (bench.top()->axi_arvalid || bench.top()->axi_awvalid); }, 200000,
      "AXI traffic");
}

void wait_release(Bench &bench) {
  bench.run_until([&] { return bench.functional_in_reset(); }, 40, "the functional reset");
  bench.run_until([&] { return !bench.functional_in_reset(); }, 40, "the functional release");
}

bool expected(const Bench::Result &result) {
  return result.error == result.expected_error && result.data == result.expected_data;
}

void check(const Bench::Result &result, const char *what, uint32_t addr, bool write) {
  if (write ? result.error == result.expected_error : expected(result)) return;
  fail("%s: %s of 0x%05x set up in cycle %lu gave 0x%08x%s, the model expects 0x%08x%s", what,
       write ? "write" : "read", addr, result.setup, result.data, result.error ? " PSLVERR" : "",
       result.expected_data, result.expected_error ? " PSLVERR" : "");
}

void check_all_registers(Bench &bench, const char *what) {
  for (const RegisterInfo &info : register_table()) {
    char label[96];
    snprintf(label, sizeof label, "%s %s", what, info.name);
    bench.check_read(reg(info.offset), label);
  }
}

uint32_t window_address(const char *name, int half = 0) { return kApbDtcm + (symbol(name) - kDtcmBase) + 4 * half; }

void finish_program(Bench &bench, bool started = false) {
  bench.axi().clear_end();
  if (!started) {
    bench.set_word(program(), "iterations", 40);
    bench.start();
  }
  bench.run_until([&] { return bench.axi().end_seen(); }, 200000, "the end of the program");
  if (bench.axi().end_seen() && bench.axi().end_code() != 0)
    fail("program after the reset ended with code 0x%lx", bench.axi().end_code());
}

// an apb access set up in each cycle from one before the fall of rst_n to the first cycle of the
// functional reset, for a functional register read and write and a power-on register write
void functional_setup_sweep(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  auto plan = std::make_shared<ResetPlan>();
  drive_resets(bench, plan);
  boot_program(bench, kModeTraffic, [&] { bench.set_word(program(), "iterations", 1000000); });
  wait_traffic(bench);

  struct Step {
    bool write;
    uint32_t offset;
    const char *what;
  };
  const Step steps[] = {
      {false, kCtrl, "CTRL read"}, {true, kCtrl, "CTRL write"}, {true, kErrpinPeriod, "ERRPIN_PERIOD write"}};
  for (const Step &probe : steps) {
    for (int offset = -1; offset <= 4; offset++) {
      uint64_t setup = bench.cycle() + 8;
      plan->assert_at = setup - offset;
      plan->release_at = setup - offset + 10;
      uint32_t data = probe.offset == kCtrl ? 0x2 : 30 + offset;
      Bench::Result result = bench.access(probe.write, reg(probe.offset), data, 0xF, setup);
      char label[96];
      snprintf(label, sizeof label, "%s set up %d cycles after the fall of rst_n", probe.what, offset);
      check(result, label, reg(probe.offset), probe.write);
      wait_release(bench);
      bench.check_read(reg(kCtrl), "CTRL after the reset");
      bench.check_read(reg(kErrpinPeriod), "ERRPIN_PERIOD after the reset");
      bench.start();
      wait_traffic(bench);
    }
  }
}

// accesses in the last cycle of the functional reset and in the first cycle after it
void functional_release_edge(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  auto plan = std::make_shared<ResetPlan>();
  drive_resets(bench, plan);
  boot_program(bench, kModeTraffic, [&] { bench.set_word(program(), "iterations", 60); });
  wait_traffic(bench);

  struct Step {
    bool write;
    uint32_t addr;
    int cycle;  // 0 is the first cycle after the release, -1 the last one in reset
    const char *what;
  };
  const uint32_t word = window_address("argument");
  const Step steps[] = {
      {false, word, -1, "window read in the last reset cycle"},
      {true, word, -1, "window write in the last reset cycle"},
      {true, reg(kCtrl), -1, "CTRL.RUN write in the last reset cycle"},
      {false, word, 0, "window read in the first cycle"},
      {true, word, 0, "window write in the first cycle"},
      {true, reg(kCtrl), 0, "CTRL.RUN write in the first cycle"},
  };
  uint32_t value = 0xA5A50000u;
  uint32_t stored = 0;  // argument is zero in the image and unused by the traffic loop
  for (const Step &probe : steps) {
    plan->assert_at = bench.cycle() + 1;
    plan->release_at = bench.cycle() + 9;
    uint64_t release = bench.cycle() + 9 + 3;
    uint32_t data = probe.addr == word ? ++value : 1;
    Bench::Result result = bench.access(probe.write, probe.addr, data, 0xF, release + probe.cycle);
    if (bench.functional_release_cycle() != release)
      fail("bench: functional release in cycle %lu, expected %lu", bench.functional_release_cycle(), release);
    if (probe.addr == word && !probe.write && !result.error) result.expected_data = stored;
    check(result, probe.what, probe.addr, probe.write);
    if (probe.addr == word && probe.write && !result.error) {
      stored = data;
      bool error = false;
      uint32_t seen = bench.read(word, &error);
      if (error || seen != data)
        fail("%s: the word reads 0x%08x%s, expected 0x%08x", probe.what, seen, error ? " PSLVERR" : "", data);
    }
    if (probe.addr == reg(kCtrl) && probe.cycle == 0) {
      bench.check_read(reg(kStatus), "STATUS after RUN in the first cycle");
      finish_program(bench, true);
      return;
    }
    if (probe.addr == reg(kCtrl)) bench.check_read(reg(kStatus), "STATUS after the refused RUN");
    bench.start();
    wait_traffic(bench);
  }
}

// rst_n low for exactly two rising edges gives a functional reset of one cycle, from edge 4 to edge 5
void functional_short_pulse(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  auto plan = std::make_shared<ResetPlan>();
  drive_resets(bench, plan);
  auto reset_cycles = std::make_shared<uint64_t>(0);
  bench.monitors.push_back([&bench, reset_cycles] {
    if (bench.functional_in_reset()) ++*reset_cycles;
  });
  boot_program(bench, kModeTraffic, [&] { bench.set_word(program(), "iterations", 1000000); });
  bench.check_write(reg(kCtrl), 3, "scrubber on");

  for (int pulse = 0; pulse < 3; pulse++) {
    wait_traffic(bench);
    bench.run(pulse * 7);
    uint64_t fall = bench.cycle() + 1;
    plan->assert_at = fall;
    plan->release_at = fall + 2;
    *reset_cycles = 0;
    auto first = bench.burst({{false, reg(kCtrl), 0, 0xF}, {false, reg(kStatus), 0, 0xF}}, fall + 5);
    if (*reset_cycles != 1)
      fail("pulse %d: the functional reset lasted %lu cycles, expected 1", pulse, *reset_cycles);
    if (bench.functional_release_cycle() != fall + 5)
      fail("pulse %d: functional release in cycle %lu, expected %lu", pulse, bench.functional_release_cycle(),
           fall + 5);
    check(first[0], "CTRL read in the first cycle after a two-edge reset", reg(kCtrl), false);
    check(first[1], "STATUS read after a two-edge reset", reg(kStatus), false);
    if (first[1].data & kRunning) fail("pulse %d: STATUS.RUN still set after the reset", pulse);
    bench.run(100);
    check_all_registers(bench, "after a two-edge reset");
    if (pulse < 2) bench.start(3);
  }
  finish_program(bench);
}

// a functional reset meeting a window write, with and without the scrubber on the bank
void functional_window_write(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  auto plan = std::make_shared<ResetPlan>();
  drive_resets(bench, plan);
  auto done = std::make_shared<uint64_t>(0);
  watch_completion(bench, done);
  bench.wait_init();

  for (int scrub = 0; scrub < 2; scrub++) {
    for (int offset = -3; offset <= 5; offset++) {
      uint32_t word = kApbDtcm + 0x8000 + 0x40 * uint32_t(offset + 3) + 0x400 * uint32_t(scrub);
      uint32_t old_value = 0x11110000u + uint32_t(offset + 3), new_value = 0x77770000u + uint32_t(offset + 3);
      uint32_t upper = 0x3C3C0000u + uint32_t(offset + 3);
      bench.check_write(word, old_value, "old low half");
      bench.check_write(word + 4, upper, "old high half");
      if (scrub) {
        bench.check_write(reg(kScrubInterval), 0, "scrub every cycle");
        bench.check_write(reg(kCtrl), 2, "scrubber on");
      }

      // edge 4 of the reset, when the functional reset asserts, falls offset cycles after the setup
      uint64_t setup = bench.cycle() + 10;
      uint64_t fall = setup + offset - 3;
      plan->assert_at = fall;
      plan->release_at = fall + 8;
      Bench::Result result = bench.access(true, word, new_value, 0xF, setup);
      uint64_t completed = *done;
      wait_release(bench);

      bool error = false;
      uint32_t low = bench.read(word, &error);
      uint32_t high = bench.read(word + 4, &error);
      char label[96];
      snprintf(label, sizeof label, "scrub %d, reset edge 4 %d cycles after the setup", scrub, offset);
      if (error) fail("%s: the word read back with PSLVERR", label);
      if (high != upper) fail("%s: the other half reads 0x%08x, expected 0x%08x", label, high, upper);
      if (setup >= fall + 4) {
        if (!result.error || low != old_value)
          fail("%s: write set up in the reset gave%s and left 0x%08x, expected PSLVERR and 0x%08x", label,
               result.error ? " PSLVERR" : " no error", low, old_value);
      } else if (completed <= fall + 3) {
        if (result.error || low != new_value)
          fail("%s: write completed in cycle %lu before edge 4 gave%s and left 0x%08x, expected 0x%08x", label,
               completed, result.error ? " PSLVERR" : " no error", low, new_value);
      } else if (completed == fall + 4 && !result.error) {
        // a response sampled at edge 4 is returned in the next cycle
        if (low != new_value)
          fail("%s: write completed without PSLVERR in the cycle after edge 4 left 0x%08x, expected 0x%08x", label,
               low, new_value);
      } else {
        if (!result.error) fail("%s: write still open after edge 4 completed without PSLVERR", label);
        if (low != old_value && low != new_value)
          fail("%s: write cut by the reset left 0x%08x, expected 0x%08x or 0x%08x", label, low, old_value, new_value);
      }
      note("%s: completed in cycle %lu, edge 4 in cycle %lu, %s, word 0x%08x", label, completed, fall + 3,
           result.error ? "PSLVERR" : "OKAY", low);
    }
  }
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after the window writes");
}

// por_n during an open apb transfer and in mid-traffic, then accesses in the first cycle of each domain
void power_on_edges(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  watch_power_on(bench);
  auto plan = std::make_shared<ResetPlan>();
  plan->power_on = true;
  drive_resets(bench, plan);
  boot_program(bench, kModeTraffic, [&] { bench.set_word(program(), "iterations", 1000000); });
  wait_traffic(bench);

  // a window read in its access phase when por_n falls
  auto open = std::make_shared<bool>(false);
  bench.monitors.push_back([&bench, open, plan] {
    Vcw_dcls_top *t = bench.top();
    if (!*open || !t->apb_psel || !t->apb_penable || t->apb_pready) return;
    *open = false;
    plan->release_at = bench.cycle() + 6;
    bench.por_assert();
  });
  *open = true;
  Bench::Result cut = bench.access(false, window_address("keep"));
  if (*open) fail("no window read was seen waiting in its access phase");
  if (!cut.error || cut.data) fail("window read cut by por_n gave 0x%08x%s, expected PSLVERR and zero", cut.data,
                                   cut.error ? " PSLVERR" : "");

  // a transfer set up while por_n is low
  bench.run(20);
  plan->assert_at = bench.cycle() + 1;
  plan->release_at = bench.cycle() + 8;
  Bench::Result held = bench.access(false, reg(kDebugAddr), 0, 0xF, bench.cycle() + 4);
  check(held, "DEBUG_ADDR read set up while por_n is low", reg(kDebugAddr), false);
  if (!held.error) fail("a read set up during the power-on reset completed without PSLVERR");

  // first cycle of the power-on domain, then with another pulse the first cycle of the functional domain
  bench.run(20);
  uint64_t release = bench.cycle() + 8;
  plan->assert_at = bench.cycle() + 1;
  plan->release_at = release;
  Bench::Result first = bench.access(true, reg(kDebugAddr), 0x80000A00u, 0xF, release + 2);
  check(first, "DEBUG_ADDR write in the first cycle of the power-on domain", reg(kDebugAddr), true);
  bench.check_read(reg(kDebugAddr), "DEBUG_ADDR after the write in the first cycle");
  bench.run(20);
  release = bench.cycle() + 8;
  plan->assert_at = bench.cycle() + 1;
  plan->release_at = release;
  auto functional = bench.burst({{true, reg(kCtrl), 1, 0xF}, {false, window_address("keep"), 0, 0xF}}, release + 3);
  if (bench.functional_release_cycle() != release + 3)
    fail("bench: functional release in cycle %lu, expected %lu", bench.functional_release_cycle(), release + 3);
  check(functional[0], "CTRL.RUN write in the first cycle of the functional domain", reg(kCtrl), true);
  check(functional[1], "window read in the first functional cycles", window_address("keep"), false);
  check_all_registers(bench, "after the power-on reset");

  // the first cycle in which the window is served after the sweep
  uint64_t zero = bench.functional_release_cycle();
  auto init = bench.burst({{true, window_address("argument"), 0x5EED0001u, 0xF},
                           {true, window_address("argument"), 0x5EED0002u, 0xF}},
                          zero + 2047);
  check(init[0], "window write in cycle 2047 of the sweep", window_address("argument"), true);
  check(init[1], "window write in cycle 2049, when INIT_DONE is set", window_address("argument"), true);
  bool error = false;
  uint32_t seen = bench.read(window_address("argument"), &error);
  if (error || seen != 0x5EED0002u) fail("argument reads 0x%08x%s after the sweep, expected 0x5eed0002", seen,
                                         error ? " PSLVERR" : "");

  // the program reloaded after the sweep runs to its end
  if (!bench.load(program())) return;
  bench.set_word(program(), "mode", kModeTraffic);
  finish_program(bench);
}

// the lock sequence armed before a functional reset and completed after it
void lock_over_reset(Bench &bench) {
  compare_safety_outputs(bench);
  for (int refused = 0; refused < 2; refused++) {
    bench.power_on();
    bench.wait_init();
    bench.check_write(reg(kLock), kLockKey1, "first key");
    bench.rst_assert();
    bench.run(6);
    if (refused) bench.check_write(reg(kScrubInterval), 5, "functional register write during the reset");
    bench.run(4);
    bench.rst_release();
    wait_release(bench);
    bench.check_write(reg(kLock), kLockKey2, "second key after the reset");
    bench.run(4);
    bench.check_read(reg(kLock), refused ? "LOCK after a refused write between the keys" : "LOCK over a reset");
    bench.check_read(reg(kStatus), "STATUS after the second key");
  }
}

Register reset_edge_functional_setup("reset_edge_functional_setup", functional_setup_sweep);
Register reset_edge_functional_release("reset_edge_functional_release", functional_release_edge);
Register reset_edge_short_pulse("reset_edge_short_pulse", functional_short_pulse);
Register reset_edge_window_write("reset_edge_window_write", functional_window_write);
Register reset_edge_power_on("reset_edge_power_on", power_on_edges);
Register reset_edge_lock_sequence("reset_edge_lock_sequence", lock_over_reset);

}  // namespace
