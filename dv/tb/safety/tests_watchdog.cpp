#include "safety_bench.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);

namespace {

void configure(Bench &bench, uint32_t minimum, uint32_t maximum) {
  bench.check_write(reg(kWdgMin), minimum, "WDG_MIN");
  bench.check_write(reg(kWdgMax), maximum, "WDG_MAX");
  bench.check_write(reg(kWdgCtrl), 1, "WDG_CTRL");
}

// a kick written with its setup in cycle w, placed at w + 1 - s = elapsed
uint64_t kick_at(Bench &bench, uint64_t start, uint64_t elapsed, uint32_t key = kKickKey) {
  uint64_t setup = start + elapsed - 1;
  bench.access(true, reg(kWdgKick), key, 0xF, setup);
  return setup + 1;
}

void expect_timeout(Bench &bench, uint64_t start, uint32_t maximum, const char *what) {
  uint64_t expected = start + maximum + 1;
  bench.run_until([&] { return bench.safe_state_seen(); }, maximum + 100, what);
  if (bench.safe_state_seen() && bench.safe_state_cycle() != expected)
    fail("%s: safe_state in cycle %lu, expected %lu", what, bench.safe_state_cycle(), expected);
  bench.run(4);
  bench.check_read(reg(kFaultStatus), what);
  bench.check_read(reg(kFaultFirst), what);
}

// the first window opens at RUN, not at the end of the reset
void first_window(Bench &bench) {
  const uint32_t maximum = 3000;
  compare_safety_outputs(bench);
  bench.power_on();
  bench.wait_init();
  configure(bench, 0, maximum);
  bench.rst_assert();
  bench.run(5);
  bench.rst_release();
  bench.run_until([&] { return bench.functional_in_reset(); }, 20, "the functional reset");
  bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the functional release");

  // reload longer than the window, the program twice over and spare words
  uint64_t reload = bench.cycle();
  bench.wait_init();
  while (bench.cycle() < reload + 2 * maximum) bench.load(program());
  bench.set_word(program(), "mode", kModeIdle);
  if (bench.safe_state_seen()) fail("watchdog expired before RUN, in cycle %lu", bench.safe_state_cycle());
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS before RUN");

  bench.start();
  expect_timeout(bench, bench.run_cycle(), maximum, "timeout counted from RUN");
}

void early_kick(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  boot_program(bench, kModeIdle, [&] { configure(bench, 100, 2000); });
  uint64_t start = bench.run_cycle();
  start = kick_at(bench, start, 100);
  start = kick_at(bench, start, 2000);
  start = kick_at(bench, start, 150);
  kick_at(bench, start, 50, 0x12345678);
  bench.run(10);
  if (bench.safe_state_seen()) fail("valid kicks or a kick with a wrong key gave safe_state");
  uint64_t early = kick_at(bench, start, 99);
  bench.run(4);
  if (!bench.safe_state_seen() || bench.safe_state_cycle() != early + 1)
    fail("early kick taking effect in cycle %lu: safe_state in cycle %lu, expected %lu", early - 1,
         bench.safe_state_cycle(), early + 1);
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after an early kick");
  bench.check_read(reg(kFaultFirst), "FAULT_FIRST after an early kick");
}

void late_kick(Bench &bench) {
  const uint32_t maximum = 700;
  compare_safety_outputs(bench);
  bench.power_on();
  boot_program(bench, kModeIdle, [&] { configure(bench, 10, maximum); });
  uint64_t start = bench.run_cycle();
  start = kick_at(bench, start, maximum);
  start = kick_at(bench, start, 10);
  start = kick_at(bench, start, 400);
  kick_at(bench, start, 600, 0x4B49434Au);
  expect_timeout(bench, start, maximum, "timeout after the last valid kick");
}

Register wdg_first_window("wdg_first_window", first_window);
Register wdg_early_kick("wdg_early_kick", early_kick);
Register wdg_late_kick("wdg_late_kick", late_kick);

}  // namespace
