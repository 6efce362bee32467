#include "safety_bench.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);

namespace {

constexpr uint32_t kSafeRequestBit = 1u << kFaultSafeReq;
constexpr uint32_t kWatchdogBit = 1u << kFaultWatchdog;
constexpr uint32_t kUncorrBit = 1u << kFaultTcmUncorr;

// scrub timing shared by every run, cycles counted from the functional release
constexpr uint32_t kScrubStep = 4;
constexpr uint32_t kScrubWord = 8;
constexpr uint64_t kScrubStart = 2400;
constexpr uint64_t kScrubStop = kScrubStart + 300;
constexpr uint32_t kInjectSingle = 1, kInjectDouble = 2;

uint32_t core_address(uint32_t apb) {
  return (apb >= kApbDtcm ? kDtcmBase + (apb - kApbDtcm) : kItcmBase + (apb - kApbItcm)) & ~7u;
}

// a word stored with one or two flipped bits in its lower half
void plant(Bench &bench, uint32_t apb, uint32_t inject, uint32_t data) {
  bench.write(reg(kEccInject), inject);
  if (!bench.write(apb, data)) fail("plant: window write to 0x%05x answered PSLVERR", apb);
}

// first rise of fault_irq since the last power-on
std::shared_ptr<uint64_t> watch_irq(Bench &bench) {
  auto rise = std::make_shared<uint64_t>(0);
  bench.monitors.push_back([&bench, rise] {
    if (!*rise && !bench.functional_in_reset() && bench.top()->fault_irq) *rise = bench.cycle();
  });
  return rise;
}

struct ScrubRun {
  uint64_t zero = 0;
  uint64_t irq_rise = 0;
  uint64_t safe_rise = 0;
  uint64_t window_setup = 0;
  bool window_error = false;
  uint32_t ecc_addr = 0, corr_count = 0, status = 0, first = 0;

  // cycle of the first ECC report, one before the output that shows it
  uint64_t report() const {
    uint64_t rise = irq_rise && safe_rise ? std::min(irq_rise, safe_rise) : irq_rise | safe_rise;
    return rise ? rise - 1 - zero : 0;
  }
};

struct Planted {
  uint32_t apb = 0;
  uint32_t inject = 0;
};

// Both scrubbers walk from word 0 at one word every kScrubStep cycles. The scrubbed word sits in bank 0
// and the window word in bank 1, so neither waits for the other. Offsets are from the release.
ScrubRun scrub_run(Bench &bench, std::shared_ptr<uint64_t> irq, const Planted *scrubbed, const Planted *window,
                   uint64_t window_setup, uint64_t request_setup = 0) {
  ScrubRun run;
  bench.power_on();
  run.zero = bench.functional_release_cycle();
  *irq = 0;
  if (!bench.wait_init()) return run;
  bench.write(reg(kFaultIrqEn), 1);
  bench.write(reg(kScrubInterval), kScrubStep);
  if (scrubbed) plant(bench, scrubbed->apb, scrubbed->inject, 0x0C0FFEE0);
  if (window) plant(bench, window->apb, window->inject, 0x5EED0001);
  bench.access(true, reg(kCtrl), 2, 0xF, run.zero + kScrubStart);
  if (window) {
    Bench::Result read = bench.access(false, window->apb, 0, 0xF, run.zero + window_setup);
    run.window_error = read.error;
    run.window_setup = read.setup - run.zero;
  }
  if (request_setup) bench.access(true, reg(kSafeReq), kSafeReqKey, 0xF, run.zero + request_setup);
  while (bench.cycle() < run.zero + kScrubStop) bench.tick();
  bench.write(reg(kCtrl), 0);
  bench.run(10);
  run.irq_rise = *irq;
  run.safe_rise = bench.safe_state_seen() ? bench.safe_state_cycle() : 0;
  run.ecc_addr = bench.read(reg(kEccAddr));
  run.corr_count = bench.read(reg(kCorrCount));
  run.status = bench.read(reg(kFaultStatus));
  run.first = bench.read(reg(kFaultFirst));
  return run;
}

// word kScrubWord of bank 0, and a word of bank 1
Planted scrub_word(bool itcm, uint32_t inject) { return {(itcm ? kApbItcm : kApbDtcm) + 8 * kScrubWord, inject}; }
Planted window_word(bool itcm, uint32_t inject) { return {(itcm ? kApbItcm : kApbDtcm) + 0x4000 + 0x40, inject}; }

// FAULT_FIRST with SAFE_REQ set one cycle before, in and one cycle after the cycle of a scrubber's
// uncorrectable report. A first run without the request places the report.
void first_scrub_request(Bench &bench) {
  auto irq = watch_irq(bench);
  Planted word = scrub_word(false, kInjectDouble);
  ScrubRun alone = scrub_run(bench, irq, &word, nullptr, 0);
  if (!alone.safe_rise) {
    fail("calibration: no safe_state after the scrubber read an uncorrectable word");
    return;
  }
  uint64_t safe = alone.safe_rise - alone.zero;
  note("scrubber's TCM_UNCORR shown by safe_state in cycle %lu after the release", safe);

  // the request's bit and safe_state follow two cycles after its setup
  for (int offset = -1; offset <= 1; offset++) {
    ScrubRun run = scrub_run(bench, irq, &word, nullptr, 0, safe - 2 + uint64_t(offset));
    uint32_t expected = offset < 0 ? kSafeRequestBit : offset > 0 ? kUncorrBit : kSafeRequestBit | kUncorrBit;
    uint64_t expected_safe = safe + uint64_t(std::min(offset, 0));
    if (run.first != expected || run.safe_rise - run.zero != expected_safe || (run.status & expected) != expected)
      fail("SAFE_REQ bit %d cycles from the scrubber's TCM_UNCORR bit: FAULT_FIRST 0x%05x, FAULT_STATUS 0x%05x, "
           "safe_state in cycle %lu, expected FAULT_FIRST 0x%05x and safe_state in cycle %lu",
           offset, run.first, run.status, run.safe_rise - run.zero, expected, expected_safe);
  }
}

// FAULT_FIRST with a watchdog timeout and SAFE_REQ. The timeout falls in cycle f = s + WDG_MAX, with
// safe_state in f + 1 and the WATCHDOG bit in f + 2. A request whose bit is set in f + 1 raises
// safe_state in the same cycle as the watchdog, and the aggregator's rule then writes FAULT_FIRST.
void first_watchdog_request(Bench &bench) {
  const uint32_t maximum = 600;
  compare_safety_outputs(bench);
  for (int offset : {-2, -1, 0, 1}) {
    bench.power_on();
    bool booted = boot_program(bench, kModeIdle, [&] {
      bench.write(reg(kWdgMin), 0);
      bench.write(reg(kWdgMax), maximum);
      bench.write(reg(kWdgCtrl), 1);
    });
    if (!booted) return;
    uint64_t timeout = bench.run_cycle() + maximum;
    uint64_t request_bit = timeout + 2 + uint64_t(offset);
    bench.access(true, reg(kSafeReq), kSafeReqKey, 0xF, request_bit - 2);
    bench.run(40);
    uint32_t first = bench.read(reg(kFaultFirst)), status = bench.read(reg(kFaultStatus));
    uint32_t expected = offset < 0 ? kSafeRequestBit : offset > 0 ? kWatchdogBit : kSafeRequestBit | kWatchdogBit;
    uint64_t expected_safe = offset < 0 ? request_bit : timeout + 1;
    if (first != expected || bench.safe_state_cycle() != expected_safe ||
        (status & (kSafeRequestBit | kWatchdogBit)) != (kSafeRequestBit | kWatchdogBit))
      fail("SAFE_REQ bit %d cycles from the WATCHDOG bit (timeout in cycle %lu): FAULT_FIRST 0x%05x, FAULT_STATUS "
           "0x%05x, safe_state in cycle %lu, expected FAULT_FIRST 0x%05x, both bits and safe_state in cycle %lu",
           offset, timeout, first, status, bench.safe_state_cycle(), expected, expected_safe);
  }
}

// ECC_ADDR when a window read and a scrub read report in one cycle
struct EccCase {
  const char *name;
  bool scrub_itcm;
  uint32_t scrub_inject;
  bool window_itcm;
  uint32_t window_inject;
  bool window_wins;
};

void ecc_same_cycle(Bench &bench) {
  static const EccCase cases[] = {
      {"ITCM scrub corrected, DTCM window uncorrectable", true, kInjectSingle, false, kInjectDouble, false},
      {"ITCM scrub uncorrectable, ITCM window corrected", true, kInjectDouble, true, kInjectSingle, false},
      {"DTCM scrub uncorrectable, DTCM window corrected", false, kInjectDouble, false, kInjectSingle, false},
      {"DTCM scrub corrected, DTCM window corrected", false, kInjectSingle, false, kInjectSingle, true},
      {"DTCM scrub corrected, ITCM window corrected", false, kInjectSingle, true, kInjectSingle, true},
  };
  auto irq = watch_irq(bench);
  const uint64_t probe_setup = kScrubStart + 60;

  for (const EccCase &test : cases) {
    Planted scrubbed = scrub_word(test.scrub_itcm, test.scrub_inject);
    Planted window = window_word(test.window_itcm, test.window_inject);
    uint32_t scrub_address = core_address(scrubbed.apb), window_address = core_address(window.apb);

    // each report alone, the window read at a fixed setup
    ScrubRun scrub_alone = scrub_run(bench, irq, &scrubbed, nullptr, 0);
    ScrubRun window_alone = scrub_run(bench, irq, nullptr, &window, probe_setup);
    if (!scrub_alone.report() || !window_alone.report()) {
      fail("%s: a report alone was not seen on fault_irq or safe_state", test.name);
      continue;
    }
    uint64_t delay = window_alone.report() - probe_setup;
    uint64_t meet = scrub_alone.report() - delay;
    note("%s: scrub report in cycle %lu, window report %lu cycles after its setup", test.name, scrub_alone.report(),
         delay);

    // both corrected: one counted cycle when they meet, two otherwise, and the later report wins
    bool both_corrected = test.scrub_inject == kInjectSingle && test.window_inject == kInjectSingle;
    for (int offset = both_corrected ? -1 : 0; offset <= (both_corrected ? 1 : 0); offset++) {
      ScrubRun run = scrub_run(bench, irq, &scrubbed, &window, meet + uint64_t(offset));
      bool window_last = offset > 0 || (offset == 0 && test.window_wins);
      uint32_t expected = window_last ? window_address : scrub_address;
      bool met;
      if (both_corrected)
        met = offset == 0 ? run.corr_count == 1 : run.corr_count == 2;
      else
        met = run.irq_rise && run.irq_rise == run.safe_rise;
      if (!met) {
        fail("%s, window read %d cycles from the scrub read: reports not placed as planned (fault_irq in cycle %lu, "
             "safe_state in %lu, CORR_COUNT %u)",
             test.name, offset, run.irq_rise - run.zero, run.safe_rise ? run.safe_rise - run.zero : 0, run.corr_count);
        continue;
      }
      if (run.window_error != (test.window_inject == kInjectDouble))
        fail("%s: window read answered %s", test.name, run.window_error ? "PSLVERR" : "without PSLVERR");
      if (run.ecc_addr != expected)
        fail("%s, window report %d cycles from the scrub report in cycle %lu: ECC_ADDR 0x%08x, expected 0x%08x (%s)",
             test.name, offset, scrub_alone.report(), run.ecc_addr, expected, window_last ? "window" : "scrubber");
    }
  }
}

// window writes to words that the scrubber is correcting, from four cycles before to four cycles after
// the scrub read of each word
void window_write_scrub(Bench &bench) {
  const uint32_t base = 4, words = 9, step = 12;
  auto irq = watch_irq(bench);
  auto low = [](uint32_t j) { return 0xA0000000u | j; };
  auto high = [](uint32_t j) { return 0xB0000000u | j << 8; };

  // placement: the first scrub report, and the report of a window write alone
  uint64_t first_scrub = 0, delay = 0;
  for (int pass = 0; pass < 3; pass++) {
    bench.power_on();
    uint64_t zero = bench.functional_release_cycle();
    *irq = 0;
    if (!bench.wait_init()) return;
    bench.write(reg(kFaultIrqEn), 1);
    bench.write(reg(kScrubInterval), step);
    for (uint32_t j = 0; j < words; j++) plant(bench, kApbDtcm + 8 * (base + j), kInjectSingle, low(j));
    uint32_t corr_before = bench.read(reg(kCorrCount));
    if (pass < 2) {
      if (pass == 0) bench.access(true, reg(kCtrl), 2, 0xF, zero + kScrubStart);
      if (pass == 1) bench.access(true, kApbDtcm + 8 * base + 4, high(0), 0xF, zero + kScrubStart + 40);
      while (bench.cycle() < zero + kScrubStart + 200 && !*irq) bench.tick();
      if (!*irq) {
        fail("placement: no TCM_CORR report in pass %d", pass);
        return;
      }
      if (pass == 0) first_scrub = *irq - 1 - zero;
      if (pass == 1) delay = *irq - 1 - zero - (kScrubStart + 40);
      continue;
    }
    note("first scrub report in cycle %lu, window write report %lu cycles after its setup", first_scrub, delay);

    bench.access(true, reg(kCtrl), 2, 0xF, zero + kScrubStart);
    for (uint32_t j = 0; j < words; j++) {
      int offset = int(j) - 4;
      uint64_t setup = zero + first_scrub + j * step - delay + uint64_t(int64_t(offset));
      if (!bench.access(true, kApbDtcm + 8 * (base + j) + 4, high(j), 0xF, setup).error) continue;
      fail("window write to word %u answered PSLVERR", j);
    }
    bench.run(3 * step);
    bench.write(reg(kCtrl), 0);
    bench.run(10);
    uint32_t corr_written = bench.read(reg(kCorrCount));

    // both halves as written, with fresh check bits
    for (uint32_t j = 0; j < words; j++) {
      bool error_low = false, error_high = false;
      uint32_t seen_low = bench.read(kApbDtcm + 8 * (base + j), &error_low);
      uint32_t seen_high = bench.read(kApbDtcm + 8 * (base + j) + 4, &error_high);
      if (error_low || error_high || seen_low != low(j) || seen_high != high(j))
        fail("word %u, window write %d cycles from its scrub read: reads 0x%08x 0x%08x%s, expected 0x%08x 0x%08x", j,
             int(j) - 4, seen_low, seen_high, error_low || error_high ? " PSLVERR" : "", low(j), high(j));
    }
    bench.run(4);
    uint32_t corr_after = bench.read(reg(kCorrCount)), status = bench.read(reg(kFaultStatus));
    if (corr_after != corr_written || (status & kUncorrBit))
      fail("read-back of the written words: CORR_COUNT %u to %u, FAULT_STATUS 0x%05x, expected no report", corr_written,
           corr_after, status);
    note("CORR_COUNT %u before the scrub, %u after the writes", corr_before, corr_written);
  }
}

// Window reads and writes of bank 0 while the scrubber requests that bank in every cycle. The window
// goes first and clean words are not written back, so every access phase lasts four cycles.
void window_over_scrub(Bench &bench) {
  auto phase = std::make_shared<int>(0);
  auto lengths = std::make_shared<std::vector<int>>();
  bench.monitors.push_back([&bench, phase, lengths] {
    Vcw_dcls_top *top = bench.top();
    if (!top->apb_psel || !top->apb_penable) return;
    (*phase)++;
    if (!top->apb_pready) return;
    lengths->push_back(*phase);
    *phase = 0;
  });

  bench.power_on();
  if (!bench.wait_init()) return;
  bench.write(reg(kScrubInterval), 0);
  bench.write(reg(kCtrl), 2);
  for (uint32_t tcm : {kApbItcm, kApbDtcm}) {
    for (uint32_t i = 0; i < 24; i++) {
      uint32_t addr = tcm + 0x100 + 8 * i;
      lengths->clear();
      bool written = bench.write(addr, 0x1000 + i);
      bool error = false;
      uint32_t value = bench.read(addr, &error);
      if (!written || error || value != 0x1000 + i)
        fail("0x%05x: write and read back gave 0x%08x%s", addr, value, written && !error ? "" : " PSLVERR");
      for (int length : *lengths)
        if (length != 4)
          fail("window access to 0x%05x with the scrubber on its bank: access phase of %d cycles, expected 4", addr,
               length);
    }
  }
  bench.write(reg(kCtrl), 0);
  bench.run(4);
  if (bench.read(reg(kFaultStatus)) != 0) fail("FAULT_STATUS 0x%05x after clean words", bench.read(reg(kFaultStatus)));
}

// rv64 encodings for the device stub
uint32_t lui(int rd, uint32_t upper) { return (upper & 0xFFFFF) << 12 | uint32_t(rd) << 7 | 0x37; }
uint32_t itype(uint32_t opcode, int funct3, int rd, int rs1, int immediate) {
  return (uint32_t(immediate) & 0xFFF) << 20 | uint32_t(rs1) << 15 | uint32_t(funct3) << 12 | uint32_t(rd) << 7 |
         opcode;
}
uint32_t store_word(int rs2, int rs1) { return uint32_t(rs2) << 20 | uint32_t(rs1) << 15 | 2u << 12 | 0x23; }
uint32_t bne_back(int rs1, int words) {
  uint32_t offset = uint32_t(-4 * words) & 0x1FFF;
  return ((offset >> 12) & 1) << 31 | ((offset >> 5) & 0x3F) << 25 | uint32_t(rs1) << 15 | 1u << 12 |
         ((offset >> 1) & 0xF) << 8 | ((offset >> 11) & 1) << 7 | 0x63;
}

constexpr int kT0 = 5, kT1 = 6, kT2 = 7, kT4 = 29;
constexpr uint32_t kJumpSelf = 0x0000006F, kMret = 0x30200073;
constexpr int kHandlerWord = 64;

void address(std::vector<uint32_t> &code, int rd, uint32_t value) {
  code.push_back(lui(rd, value >> 12));
  code.push_back(itype(0x13, 0, rd, rd, int(value & 0xFFF)));
  code.push_back(itype(0x13, 1, rd, rd, 32));
  code.push_back(itype(0x13, 5, rd, rd, 32));
}

void delay(std::vector<uint32_t> &code, int iterations) {
  code.push_back(itype(0x13, 0, kT2, 0, iterations));
  code.push_back(itype(0x13, 0, kT2, kT2, -1));
  code.push_back(bne_back(kT2, 1));
}

// BUS_ERR_ADDR after a SLVERR load, a DECERR store, a load that times out, and a load that fails at
// once while the timed-out read is still open. Access faults return to the next instruction.
void bus_error_order(Bench &bench) {
  const uint32_t timeout = 40;
  const uint32_t slverr = kSlverrBase + 0x10, decerr = kDecerrBase + 0x20, slow = kSlowBase + 0x30;
  const uint32_t refused = kSlverrBase + 0x40;
  bench.options().slow_latency = 400;
  std::vector<uint32_t> code;
  address(code, kT2, kItcmBase + 4 * kHandlerWord);
  code.push_back(itype(0x73, 1, 0, kT2, 0x305));
  address(code, kT0, slverr);
  code.push_back(itype(0x03, 2, kT1, kT0, 0));
  delay(code, 200);
  address(code, kT0, decerr);
  code.push_back(store_word(kT1, kT0));
  delay(code, 200);
  address(code, kT0, slow);
  code.push_back(itype(0x03, 2, kT1, kT0, 0));
  delay(code, 40);
  address(code, kT0, refused);
  code.push_back(itype(0x03, 2, kT1, kT0, 0));
  code.push_back(kJumpSelf);
  if (code.size() > kHandlerWord) fail("stub: %zu words overlap the handler", code.size());
  while (code.size() < kHandlerWord) code.push_back(kJumpSelf);
  code.push_back(itype(0x73, 2, kT4, 0, 0x341));
  code.push_back(itype(0x13, 0, kT4, kT4, 4));
  code.push_back(itype(0x73, 1, 0, kT4, 0x341));
  code.push_back(kMret);

  // each response handshake, and the issue of every read and write
  auto responses = std::make_shared<std::vector<uint64_t>>();
  auto issued = std::make_shared<std::vector<uint32_t>>();
  bench.monitors.push_back([&bench, responses, issued] {
    Vcw_dcls_top *top = bench.top();
    if ((top->axi_rvalid && top->axi_rready) || (top->axi_bvalid && top->axi_bready)) responses->push_back(bench.cycle());
    if (top->axi_arvalid && top->axi_arready) issued->push_back(top->axi_araddr);
    if (top->axi_awvalid && top->axi_awready) issued->push_back(top->axi_awaddr);
  });

  bench.power_on();
  if (!bench.wait_init()) return;
  bench.write(reg(kBusTimeout), timeout);
  for (size_t i = 0; i < code.size(); i++)
    if (!bench.write(kApbItcm + 4 * uint32_t(i), code[i])) fail("stub: window write %zu answered PSLVERR", i);
  if (!bench.start()) return;

  const uint32_t expected[] = {slverr, decerr};
  for (int step = 0; step < 2; step++) {
    bench.run_until([&] { return responses->size() > size_t(step); }, 4000, "an error response");
    bench.run(20);
    uint32_t seen = bench.read(reg(kBusErrAddr));
    if (seen != expected[step])
      fail("BUS_ERR_ADDR 0x%08x after error response %d, expected 0x%08x", seen, step + 1, expected[step]);
  }
  bench.run_until([&] { return issued->size() >= 3; }, 4000, "the slow read");
  bench.run(timeout + 150);
  uint32_t seen = bench.read(reg(kBusErrAddr)), status = bench.read(reg(kFaultStatus));
  uint32_t wanted = 1u << cw_tlm::kFaultBusTimeout | 1u << cw_tlm::kFaultBusError;
  if (seen != slow || (status & wanted) != wanted || issued->size() != 3)
    fail("after the timeout and a load refused at once: BUS_ERR_ADDR 0x%08x, FAULT_STATUS 0x%05x, %zu accesses issued, "
         "expected 0x%08x, BUS_TIMEOUT and BUS_ERROR, 3 issued",
         seen, status, issued->size(), slow);
}

Register fault_first_scrub_request("fault_first_scrub_request", first_scrub_request);
Register fault_first_watchdog_request("fault_first_watchdog_request", first_watchdog_request);
Register fault_ecc_same_cycle("fault_ecc_same_cycle", ecc_same_cycle);
Register fault_window_write_scrub("fault_window_write_scrub", window_write_scrub);
Register fault_window_over_scrub("fault_window_over_scrub", window_over_scrub);
Register fault_bus_error_order("fault_bus_error_order", bus_error_order);

}  // namespace
