#include "safety_bench.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);
void scrub_all(Bench &bench);

namespace {

const std::pair<uint32_t, uint32_t> kPowerOnSettings[] = {
    {kDebugAddr, 0x80000900u}, {kCkptInterval, 512},        {kBusTimeout, 0x800},  {kWdgMax, 0x00200000},
    {kWdgMin, 3},              {kReactTimeout, 0x20},       {kErrpinPeriod, 9},    {kFaultIrqEn, 1},
    {kSelftestPeriod, 0x20000}, {kScrubInterval, 77},
};

void check_registers(Bench &bench, const char *what) {
  for (const RegisterInfo &info : register_table()) {
    char label[96];
    snprintf(label, sizeof label, "%s %s", what, info.name);
    bench.check_read(reg(info.offset), label);
  }
}

void check_image(Bench &bench, bool expect_program) {
  for (const auto &segment : program().segments) {
    bool itcm = segment.first < kDtcmBase;
    uint32_t window = itcm ? uint32_t(segment.first - kItcmBase) : kApbDtcm + uint32_t(segment.first - kDtcmBase);
    if (!itcm) continue;
    for (size_t offset = 0; offset + 4 <= segment.second.size(); offset += 4) {
      uint32_t expected = 0;
      for (int i = 0; expect_program && i < 4; i++) expected |= uint32_t(segment.second[offset + i]) << (8 * i);
      bool error = false;
      uint32_t seen = bench.read(window + uint32_t(offset), &error);
      if (error || seen != expected) {
        fail("ITCM 0x%lx reads 0x%08x%s, expected 0x%08x", segment.first + offset, seen, error ? " PSLVERR" : "",
             expected);
        return;
      }
    }
  }
  for (int i = 0; i < 64; i++) {
    uint64_t expected = expect_program ? 0x5A5A000000000000ull ^ (uint64_t(i) * 0x0101010101ull) : 0;
    uint64_t seen = read_dtcm(bench, "keep", 2 * i) | uint64_t(read_dtcm(bench, "keep", 2 * i + 1)) << 32;
    if (seen != expected) {
      fail("DTCM keep[%d] reads 0x%016lx, expected 0x%016lx", i, seen, expected);
      return;
    }
  }
}

// island outputs while a reset holds the logic behind them
void watch_ports(Bench &bench, bool power_on, uint64_t from) {
  auto reported = std::make_shared<bool>(false);
  bench.monitors.push_back([&bench, power_on, from, reported] {
    if (*reported || bench.cycle() < from) return;
    Vcw_dcls_top *t = bench.top();
    bool active = power_on ? !t->por_n : bench.functional_in_reset();
    if (!active) return;
    const char *what = nullptr;
    if (t->axi_arvalid || t->axi_awvalid || t->axi_wvalid || t->axi_rready || t->axi_bready) what = "AXI valid or ready";
    if (power_on && t->apb_pready) what = "apb_pready";
    if (power_on && (t->safe_state || t->fault_irq || t->err_pin)) what = "a safety output";
    if (!what) return;
    *reported = true;
    fail("%s high in cycle %lu during %s", what, bench.cycle(), power_on ? "por_n" : "the functional reset");
  });
}

// a response offered in the first cycle after the reset must not be taken
void offer_stray_response(Bench &bench) {
  bench.monitors.push_back([&bench] {
    if (bench.functional_in_reset() || bench.cycle() != bench.functional_release_cycle()) return;
    Vcw_dcls_top *t = bench.top();
    t->axi_rvalid = 1;
    t->axi_rdata = 0xDEADBEEFDEADBEEFull;
    t->axi_rresp = 0;
    t->axi_bvalid = 1;
    t->axi_bresp = 0;
    t->eval();
    if (t->axi_rready || t->axi_bready) fail("stray AXI response accepted in the first cycle after reset");
  });
}

void boot_traffic(Bench &bench, bool lock) {
  boot_program(bench, kModeTraffic, [&] {
    bench.set_word(program(), "iterations", 1000000);
    for (const auto &setting : kPowerOnSettings) bench.check_write(reg(setting.first), setting.second, "setup");
    bench.check_write(reg(kEccInject), 1, "setup");
    if (lock) {
      bench.check_write(reg(kLock), kLockKey1, "setup");
      bench.check_write(reg(kLock), kLockKey2, "setup");
    }
  });
  bench.check_write(reg(kCtrl), 3, "scrubber on");
  bench.run_until(
      [&] { return bench.axi().log().size() >= 30 && (bench.top()->axi_arvalid || bench.top()->axi_awvalid); }, 200000,
      "AXI traffic");
}

void finish_program(Bench &bench) {
  bench.set_word(program(), "iterations", 40);
  bench.start();
  bench.run_until([&] { return bench.axi().end_seen(); }, 200000, "the end of the rerun program");
  if (bench.axi().end_seen() && bench.axi().end_code() != 0)
    fail("program rerun after reset ended with code 0x%lx", bench.axi().end_code());
}

void functional_reset_traffic(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  boot_traffic(bench, true);
  watch_ports(bench, false, 0);
  offer_stray_response(bench);

  bench.rst_assert();
  bench.run(6);
  bench.check_read(reg(kDebugAddr), "power-on register in functional reset");
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS in functional reset");
  bench.check_read(reg(kCtrl), "CTRL in functional reset");
  bench.check_read(reg(kScrubInterval), "SCRUB_INTERVAL in functional reset");
  bench.check_read(kApbDtcm + 0x100, "window in functional reset", false);
  bench.check_read(reg(kId), "ID in functional reset");
  bench.check_write(reg(kWdgMin), 5, "power-on register write in functional reset");
  bench.run(6);
  bench.rst_release();
  uint64_t release = bench.cycle();
  auto edge = bench.burst({{false, reg(kCtrl), 0, 0xF}, {false, reg(kCtrl), 0, 0xF}}, release + 1);
  if (!edge[0].error) fail("CTRL read in cycle %lu, before the functional domain leaves reset, was served", release + 1);
  if (edge[1].error) fail("CTRL read in the first cycle after the functional reset answered PSLVERR");
  if (bench.functional_release_cycle() != release + 3)
    fail("bench: functional release in cycle %lu, expected %lu", bench.functional_release_cycle(), release + 3);

  check_registers(bench, "after functional reset");
  check_image(bench, true);
  finish_program(bench);
}

void power_on_reset_traffic(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  boot_traffic(bench, false);
  watch_ports(bench, true, 0);
  offer_stray_response(bench);

  for (int pulse = 0; pulse < 2; pulse++) {
    bench.por_assert();
    bench.run(6);
    bench.por_release();
    uint64_t release = bench.cycle();
    Bench::Result early = bench.access(false, reg(pulse == 0 ? kLock : kCtrl), 0, 0xF, release + 2);
    if (early.error != early.expected_error || early.data != early.expected_data)
      fail("%s read in the cycle the power-on domain leaves reset gave 0x%08x%s", pulse == 0 ? "LOCK" : "CTRL",
           early.data, early.error ? " PSLVERR" : "");
    bench.check_read(reg(kCtrl), "CTRL after power-on reset");
    check_registers(bench, "after power-on reset");
    bench.wait_init();
    check_image(bench, false);
    if (pulse == 0) {
      boot_traffic(bench, false);
    }
  }
  bench.load(program());
  bench.set_word(program(), "mode", kModeTraffic);
  finish_program(bench);
}

void reset_during_sweep(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  bench.run(1000);
  bench.rst_assert();
  bench.run(4);
  bench.rst_release();
  bench.run_until([&] { return bench.functional_in_reset(); }, 20, "the functional reset");
  bench.run_until([&] { return !bench.functional_in_reset(); }, 20, "the functional release");
  uint64_t zero = bench.functional_release_cycle();
  auto init = bench.burst({{false, reg(kStatus), 0, 0xF}, {false, reg(kStatus), 0, 0xF}}, zero + 2047);
  if ((init[0].data & 1) || !(init[1].data & 1))
    fail("STATUS in cycles 2047 and 2049 of the restarted sweep is 0x%08x and 0x%08x", init[0].data, init[1].data);
  bench.run_until([&] { return bench.read(reg(kStatus)) & 1; }, 20000, "INIT_DONE");
  note("INIT_DONE seen in cycle %lu after the release", bench.cycle() - zero);

  scrub_all(bench);
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after a full scrub");
  bench.check_read(reg(kCorrCount), "CORR_COUNT after a full scrub");
  for (uint32_t tcm : {kApbItcm, kApbDtcm})
    for (uint32_t bank = 0; bank < 4; bank++)
      for (uint32_t offset : {0x0u, 0x2004u, 0x3FFCu}) {
        bool error = false;
        uint32_t value = bench.read(tcm + bank * 0x4000 + offset, &error);
        if (error || value) fail("window 0x%05x reads 0x%08x%s after the restarted sweep", tcm + bank * 0x4000 + offset,
                                 value, error ? " PSLVERR" : "");
      }
}

Register reset_functional_traffic("reset_functional_traffic", functional_reset_traffic, 1000000);
Register reset_power_on_traffic("reset_power_on_traffic", power_on_reset_traffic, 1000000);
Register reset_during_init("reset_during_init", reset_during_sweep);

}  // namespace
