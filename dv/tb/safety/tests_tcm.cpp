#include <algorithm>

#include "safety_bench.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);
void scrub_all(Bench &bench);

namespace {

// window byte image over the zero words left by the initialization sweep
struct WindowImage {
  std::map<uint32_t, uint8_t> bytes;
  void write(uint32_t addr, uint32_t data, uint8_t strobe) {
    for (int i = 0; i < 4; i++)
      if (strobe & (1 << i)) bytes[(addr & ~3u) + i] = uint8_t(data >> (8 * i));
  }
  uint32_t read(uint32_t addr) const {
    uint32_t value = 0;
    for (int i = 0; i < 4; i++) {
      auto it = bytes.find((addr & ~3u) + i);
      if (it != bytes.end()) value |= uint32_t(it->second) << (8 * i);
    }
    return value;
  }
};

void check_window(Bench &bench, const WindowImage &image, const char *what) {
  std::map<uint32_t, bool> words;
  for (const auto &byte : image.bytes) words[byte.first & ~3u] = true;
  for (const auto &word : words) {
    bool error = false;
    uint32_t value = bench.read(word.first, &error);
    if (error || value != image.read(word.first))
      fail("%s: window 0x%05x reads 0x%08x%s, expected 0x%08x", what, word.first, value, error ? " PSLVERR" : "",
           image.read(word.first));
  }
}

void init_from_random(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  bench.wait_init();

  // partial words on the first and last words of every bank
  WindowImage image;
  uint32_t data = 0x11223344;
  const uint8_t strobes[] = {0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0x0, 0x9, 0xF};
  int k = 0;
  for (uint32_t tcm : {kApbItcm, kApbDtcm})
    for (uint32_t bank = 0; bank < 4; bank++)
      for (uint32_t offset : {0x0u, 0x4u, 0x3FF8u, 0x3FFCu}) {
        uint32_t addr = tcm + bank * 0x4000 + offset + (k % 4);
        uint8_t strobe = strobes[k++ % 10];
        data = data * 0x9E3779B1u + 7;
        if (!bench.write(addr, data, strobe)) fail("window write to 0x%05x strobe 0x%x answered PSLVERR", addr, strobe);
        image.write(addr, data, strobe);
      }
  check_window(bench, image, "partial writes");

  scrub_all(bench);
  bench.check_read(reg(kFaultStatus), "FAULT_STATUS after a full scrub");
  bench.check_read(reg(kCorrCount), "CORR_COUNT after a full scrub");
  check_window(bench, image, "after the scrub");
}

void window_while_running(Bench &bench) {
  compare_safety_outputs(bench);
  bench.power_on();
  boot_program(bench, kModeIdle);
  bench.run(50);
  const auto &segment = program().segments.front();
  uint32_t word = segment.second[0] | segment.second[1] << 8 | segment.second[2] << 16 | uint32_t(segment.second[3]) << 24;
  bench.check_write(kApbItcm, ~word, "window write while running");
  bench.check_write(kApbDtcm + 0x800, 0x1234, "window write while running");
  bool error = false;
  uint32_t seen = bench.read(kApbItcm, &error);
  if (error || seen != word) fail("ITCM word 0 reads 0x%08x%s while running, expected 0x%08x", seen,
                                  error ? " PSLVERR" : "", word);
  for (size_t offset = 0; offset + 4 <= segment.second.size(); offset += 4) {
    uint32_t expected = 0;
    for (int i = 0; i < 4; i++) expected |= uint32_t(segment.second[offset + i]) << (8 * i);
    seen = bench.read(kApbItcm + uint32_t(segment.first - kItcmBase + offset), &error);
    if (error || seen != expected) {
      fail("ITCM 0x%lx reads 0x%08x%s while running, expected 0x%08x", segment.first + offset, seen,
           error ? " PSLVERR" : "", expected);
      break;
    }
  }
}

void single_error(Bench &bench) {
  bench.power_on();
  bench.wait_init();
  const uint32_t addr = kApbDtcm + 0x100;

  bench.write(reg(kEccInject), 1);
  bench.write(addr, 0xA5A5F00F);
  if (bench.read(reg(kEccInject)) != 0) fail("ECC_INJECT not cleared by the window write");
  bool error = false;
  uint32_t value = bench.read(addr, &error);
  if (error || value != 0xA5A5F00F) fail("single error read 0x%08x%s, expected 0xa5a5f00f corrected", value,
                                         error ? " PSLVERR" : "");
  bench.run(4);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (status != 1u << cw_tlm::kFaultTcmCorr) fail("FAULT_STATUS 0x%08x after a corrected read, expected 0x1", status);
  if (bench.read(reg(kCorrCount)) != 1) fail("CORR_COUNT %u after one corrected read", bench.read(reg(kCorrCount)));
  if (bench.read(reg(kEccAddr)) != kDtcmBase + 0x100) fail("ECC_ADDR 0x%08x", bench.read(reg(kEccAddr)));
  if (bench.top()->fault_irq) fail("fault_irq high with FAULT_IRQ_EN clear");
  bench.write(reg(kFaultIrqEn), 1);
  bench.run(2);
  if (!bench.top()->fault_irq) fail("fault_irq low with TCM_CORR set and FAULT_IRQ_EN.CORRECTED");
  if (bench.top()->safe_state) fail("safe_state after a corrected error");

  // the window does not write back, the upper half reads the same codeword
  bench.read(addr + 4, &error);
  bench.run(4);
  if (bench.read(reg(kCorrCount)) != 2) fail("CORR_COUNT %u after two corrected reads", bench.read(reg(kCorrCount)));

  // the scrubber writes the corrected word back once
  bench.write(reg(kFaultStatus), 0xFFFF);
  bench.run(2);
  if (bench.top()->fault_irq) fail("fault_irq still high after TCM_CORR cleared");
  scrub_all(bench);
  if (bench.read(reg(kCorrCount)) != 3) fail("CORR_COUNT %u after the scrub, expected 3", bench.read(reg(kCorrCount)));
  value = bench.read(addr, &error);
  bench.run(4);
  if (error || value != 0xA5A5F00F || bench.read(reg(kCorrCount)) != 3)
    fail("word after scrub reads 0x%08x, CORR_COUNT %u, expected clean", value, bench.read(reg(kCorrCount)));
}

void double_error_window(Bench &bench) {
  bench.power_on();
  bench.wait_init();
  const uint32_t first = kApbDtcm + 0x200, second = kApbDtcm + 0x208;
  bench.write(reg(kEccInject), 3);
  bench.write(first, 0x12345678);
  bench.write(reg(kEccInject), 2);
  bench.write(second, 0x9ABCDEF0);
  bench.run(4);
  if (bench.read(reg(kFaultStatus)) != 0) fail("fault reported by the injecting writes");

  // a full-strobe write over an uncorrectable word fails but is performed
  bool error = !bench.write(second, 0x0BADF00D);
  if (!error) fail("write over an uncorrectable word accepted");
  bench.run(4);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (!(status & (1u << cw_tlm::kFaultTcmUncorr))) fail("FAULT_STATUS 0x%08x without TCM_UNCORR", status);
  if (!bench.top()->safe_state) fail("safe_state low after an uncorrectable word");
  if (bench.read(reg(kFaultFirst)) != 1u << cw_tlm::kFaultTcmUncorr) fail("FAULT_FIRST 0x%08x", bench.read(reg(kFaultFirst)));
  if (bench.read(reg(kEccAddr)) != kDtcmBase + 0x208) fail("ECC_ADDR 0x%08x", bench.read(reg(kEccAddr)));
  uint32_t value = bench.read(second, &error);
  if (error || value != 0x0BADF00D) fail("rewritten word reads 0x%08x%s", value, error ? " PSLVERR" : "");

  // a partial write is refused and not performed
  if (bench.write(first, 0xFFFF, 0x3)) fail("partial write over an uncorrectable word accepted");
  bench.read(first, &error);
  if (!error) fail("uncorrectable word readable after a refused partial write");
  bench.read(first + 4, &error);
  if (!error) fail("upper half of an uncorrectable word readable");
}

void double_error_load(Bench &bench) {
  bench.power_on();
  const uint32_t target = kDtcmBase + 0x1000;
  const Probe *valid = bench.core_signal(0, "ret_valid");
  const Probe *kind = bench.core_signal(0, "ret_trap_kind");
  const Probe *cause = bench.core_signal(0, "ret_trap_cause");
  const Probe *tval = bench.core_signal(0, "ret_trap_tval");
  int traps = 0;
  bench.monitors.push_back([&] {
    if (!bench.value(valid) || !bench.value(kind)) return;
    traps++;
    if (bench.value(kind) != 1 || bench.value(cause) != 5 || bench.value(tval) != target)
      fail("trap kind %lu cause %lu tval 0x%lx, expected load access fault at 0x%08x", bench.value(kind),
           bench.value(cause), bench.value(tval), target);
  });
  boot_program(bench, kModeLoadWord, [&] {
    bench.set_word(program(), "argument", target);
    bench.write(reg(kEccInject), 2);
    bench.write(kApbDtcm + (target - kDtcmBase), 0x600DF00D);
  });
  bench.run_until([&] { return bench.safe_state_seen(); }, 5000, "safe_state after the uncorrectable load");
  bench.run(20);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (status != 1u << cw_tlm::kFaultTcmUncorr) fail("FAULT_STATUS 0x%08x, expected TCM_UNCORR alone", status);
  if (bench.read(reg(kFaultFirst)) != 1u << cw_tlm::kFaultTcmUncorr) fail("FAULT_FIRST 0x%08x", bench.read(reg(kFaultFirst)));
  if (bench.read(reg(kEccAddr)) != target) fail("ECC_ADDR 0x%08x, expected 0x%08x", bench.read(reg(kEccAddr)), target);
  uint32_t result = read_dtcm(bench, "result");
  if (result == 0x600DF00D || result == 0x600DF00E) fail("the faulting load returned data 0x%08x to the program", result);
  note("%d trap entries seen before the halt", traps);
}

// large arrays outside the cores, read and written word by word
struct Arrays {
  std::vector<vpiHandle> words;
  std::map<std::string, bool> seen;
  std::map<std::string, size_t> sizes;
  std::vector<std::string> modules;
  void collect(vpiHandle module) {
    modules.push_back(vpi_get_str(vpiFullName, module) ? vpi_get_str(vpiFullName, module) : "?");
    std::string def = vpi_get_str(vpiDefName, module) ? vpi_get_str(vpiDefName, module) : "";
    if (def == "cw_core") return;
    for (int kind : {vpiMemory, vpiReg}) {
      vpiHandle it = vpi_iterate(kind, module);
      while (it) {
        vpiHandle array = vpi_scan(it);
        if (!array) break;
        int type = vpi_get(vpiType, array);
        if (type != vpiMemory && type != vpiRegArray) continue;
        const char *full = vpi_get_str(vpiFullName, array);
        if (!full || seen[full]) continue;
        seen[full] = true;
        vpiHandle elements = vpi_iterate(vpiReg, array);
        if (!elements) elements = vpi_iterate(vpiMemoryWord, array);
        std::vector<vpiHandle> found;
        while (elements) {
          vpiHandle word = vpi_scan(elements);
          if (!word) break;
          found.push_back(word);
        }
        sizes[full] = found.size();
        if (found.size() >= 1024) words.insert(words.end(), found.begin(), found.end());
      }
    }
    for (int kind : {vpiModule, vpiInternalScope}) {
      vpiHandle children = vpi_iterate(kind, module);
      while (children) {
        vpiHandle child = vpi_scan(children);
        if (!child) break;
        const char *name = vpi_get_str(vpiFullName, child);
        if (name && std::find(modules.begin(), modules.end(), std::string(name)) != modules.end()) continue;
        collect(child);
      }
    }
  }
  std::vector<std::vector<uint32_t>> snapshot() const {
    std::vector<std::vector<uint32_t>> values(words.size());
    for (size_t i = 0; i < words.size(); i++) {
      s_vpi_value value;
      value.format = vpiVectorVal;
      vpi_get_value(words[i], &value);
      int count = (vpi_get(vpiSize, words[i]) + 31) / 32;
      for (int w = 0; w < count; w++) values[i].push_back(value.value.vector[w].aval);
    }
    return values;
  }
  void put(size_t index, const std::vector<uint32_t> &data) {
    std::vector<s_vpi_vecval> vector(data.size());
    for (size_t w = 0; w < data.size(); w++) vector[w] = {data[w], 0};
    s_vpi_value value;
    value.format = vpiVectorVal;
    value.value.vector = vector.data();
    vpi_put_value(words[index], &value, nullptr, vpiNoDelay);
  }
};

std::vector<size_t> changed(const std::vector<std::vector<uint32_t>> &before,
                            const std::vector<std::vector<uint32_t>> &after) {
  std::vector<size_t> result;
  for (size_t i = 0; i < before.size(); i++)
    if (before[i] != after[i]) result.push_back(i);
  return result;
}

// The RAM model is changed through VPI, because no port can place a word at the wrong
// address. The two storage rows are found by what a window write changes.
void wrong_address(Bench &bench) {
  bench.power_on();
  bench.wait_init();
  Arrays arrays;
  vpiHandle roots = vpi_iterate(vpiModule, nullptr);
  while (roots) {
    vpiHandle root = vpi_scan(roots);
    if (!root) break;
    arrays.collect(root);
  }
  if (arrays.words.empty()) {
    for (const auto &size : arrays.sizes) note("array %s with %zu words", size.first.c_str(), size.second);
    fail("vpi: no TCM storage array found");
    return;
  }

  const uint32_t first = kApbDtcm + 0x400, second = kApbDtcm + 0x408;  // word addresses differ in bit 0
  auto base = arrays.snapshot();
  bench.write(first, 0x11111111);
  bench.write(first + 4, 0x22222222);
  bench.run(6);
  auto after_first = arrays.snapshot();
  bench.write(second, 0x33333333);
  bench.write(second + 4, 0x44444444);
  bench.run(6);
  auto after_second = arrays.snapshot();
  std::vector<size_t> rows_first = changed(base, after_first), rows_second = changed(after_first, after_second);
  if (rows_first.empty() || rows_first.size() != rows_second.size()) {
    fail("vpi: storage of the two words not identified (%zu and %zu rows changed)", rows_first.size(),
         rows_second.size());
    return;
  }
  for (size_t i = 0; i < rows_first.size(); i++) {
    arrays.put(rows_first[i], after_second[rows_second[i]]);
    arrays.put(rows_second[i], after_second[rows_first[i]]);
  }
  bench.top()->eval();
  note("swapped %zu storage rows of DTCM words 0x400 and 0x408", rows_first.size());

  bool error = false;
  uint32_t value = bench.read(first, &error);
  if (!error) fail("word read from the wrong address returned 0x%08x without PSLVERR", value);
  bench.run(4);
  uint32_t status = bench.read(reg(kFaultStatus));
  if (!(status & (1u << cw_tlm::kFaultTcmUncorr)) || (status & (1u << cw_tlm::kFaultTcmCorr)))
    fail("FAULT_STATUS 0x%08x after a wrong-address read, expected TCM_UNCORR and no TCM_CORR", status);
  if (bench.read(reg(kEccAddr)) != kDtcmBase + 0x400) fail("ECC_ADDR 0x%08x", bench.read(reg(kEccAddr)));
}

Register tcm_init_random("tcm_init_random", init_from_random);
Register tcm_window_run("tcm_window_run", window_while_running);
Register tcm_single_error("tcm_single_error", single_error);
Register tcm_double_error_window("tcm_double_error_window", double_error_window);
Register tcm_double_error_load("tcm_double_error_load", double_error_load);
Register tcm_wrong_address("tcm_wrong_address", wrong_address);

}  // namespace
