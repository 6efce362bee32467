#include <algorithm>

#include "recovery_watch.h"

using namespace cw_tlm;

void compare_safety_outputs(Bench &bench);
uint32_t read_dtcm(Bench &bench, const char *name, int index = 0);

namespace {

constexpr uint32_t kReads = 400;
constexpr uint32_t kHoldLevel = 63;
constexpr uint32_t kDepth = 64;
constexpr uint32_t kBranch = 0x00b2f363;    // bgeu t0, a1, 2f in the time-read loop
constexpr uint32_t kSecondRead = 0xc0102373;  // csrr t1, time

size_t storage_index(const DesignState &state, const char *suffix) {
  std::string end(suffix);
  for (size_t i = 0; i < state.words.size(); i++) {
    const std::string &name = state.words[i].name;
    if (name.size() >= end.size() && name.compare(name.size() - end.size(), end.size(), end) == 0) return i;
  }
  fail("vpi: no storage word named *%s", suffix);
  return state.words.size();
}

// The branch after the time read in the loop is replaced by a second time read, so every pass
// retires two back-to-back input reads. The second one waits in writeback for the two-cycle
// spacing of input reads and still drains when the high-water checkpoint freezes the core.
bool pair_reads(Bench &bench) {
  const ElfImage &image = program();
  uint32_t start = symbol("input_reads");
  for (const auto &segment : image.segments) {
    uint64_t base = segment.first;
    const std::vector<uint8_t> &bytes = segment.second;
    if (start < base || start >= base + bytes.size()) continue;
    for (uint64_t offset = start - base; offset + 4 <= bytes.size() && offset < start - base + 32; offset += 2) {
      uint32_t word = bytes[offset] | bytes[offset + 1] << 8 | bytes[offset + 2] << 16 | uint32_t(bytes[offset + 3]) << 24;
      if (word != kBranch) continue;
      uint32_t window = uint32_t(base + offset - kItcmBase);
      uint32_t low = window & ~3u;
      int shift = 8 * (window & 3u);
      uint8_t strobe = uint8_t(0xF << (window & 3u)) & 0xF;
      bool written = bench.write(low, kSecondRead << shift, strobe);
      if (shift) written = bench.write(low + 4, kSecondRead >> (32 - shift), uint8_t(0xF >> (4 - (window & 3u)))) && written;
      if (!written) fail("program: window write of the second time read answered PSLVERR");
      return written;
    }
  }
  fail("program: no bgeu t0, a1 in the first 32 bytes of input_reads");
  return false;
}

// One debug entry before the reads puts the first read of a pair at the 62nd reserved entry, so
// its partner drains in the high-water checkpoint's freeze and takes the count to the hold level
// of 63. An input read then waits in writeback until the validation, and no event is lost.
void replay_hold(Bench &bench) {
  compare_safety_outputs(bench);
  bench.track_divergence(false);
  bench.power_on();
  bench.clear_divergence();
  if (!bench.model().recovery()) {
    fail("the design has no rollback path, so the replay log is absent");
    return;
  }
  RecoveryWatch watch(bench);
  if (!watch.ready()) return;
  Recovery &model = *bench.model().recovery();
  DesignState state;
  state.collect();
  size_t full = storage_index(state, ".u_replay.full");
  size_t high = storage_index(state, ".u_replay.high");
  if (full == state.words.size() || high == state.words.size()) return;

  bool ok = boot_program(bench, kModeInputReads, [&] {
    bench.set_word(program(), "iterations", kReads);
    bench.check_write(reg(kCkptInterval), 4096, "CKPT_INTERVAL");
    pair_reads(bench);
  });
  if (!ok) return;
  bench.track_divergence(true);

  size_t most = 0;
  uint64_t high_rise = 0, full_rise = 0, full_fall = 0, held_reads = 0;
  bool last_full = false, last_high = false;
  uint64_t last_read = 0;
  uint64_t debug_step = 0;
  watch.on_retire = [&](uint64_t cycle, const Recovery::Event &event) {
    if (event.input_read) {
      last_read = cycle;
      if (!debug_step) bench.debug_req = 1;
    }
    if (event.kind == Recovery::kDebug && !debug_step) {
      debug_step = event.step;
      bench.debug_req = 0;
    }
  };
  bench.monitors.push_back([&] {
    most = std::max(most, model.replay_reserved());
    bool now_full = state.read(full)[0] & 1;
    bool now_high = state.read(high)[0] & 1;
    if (now_high && !last_high && !high_rise) high_rise = bench.cycle();
    if (now_full && !last_full && !full_rise) full_rise = bench.cycle();
    if (!now_full && last_full && full_rise && !full_fall) full_fall = bench.cycle();
    if (last_full && last_read == bench.cycle()) held_reads++;
    last_full = now_full;
    last_high = now_high;
  });

  if (!bench.run_until([&] { return full_rise != 0 || model.checkpoint_count() >= 1; }, 50000,
                       "the hold level or the high-water checkpoint"))
    return;
  bench.run(40);
  note("high-water mark in cycle %lu, hold level in cycle %lu, released in cycle %lu, %zu entries reserved at most",
       high_rise, full_rise, full_fall, most);
  if (!debug_step) fail("no debug entry before the high-water mark");
  if (!full_rise) fail("the replay log never reached its hold level, %zu entries reserved at most", most);
  if (most != kHoldLevel) fail("%zu replay entries reserved at most, expected the hold level of %u", most, kHoldLevel);
  if (full_rise && !full_fall) fail("the replay log stayed at its hold level for 40 cycles");
  if (held_reads) fail("%lu input reads retired while the replay log was at its hold level", held_reads);

  bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 400000, "the end of the program");
  if (bench.safe_state_seen()) fail("safe_state in cycle %lu", bench.safe_state_cycle());
  if (bench.axi().end_code()) fail("program ended with code 0x%lx", bench.axi().end_code());
  if (most > kDepth) fail("%zu replay entries reserved, above the depth of %u", most, kDepth);
  if (read_dtcm(bench, "result", 2) != kReads)
    fail("%u passes of the read loop, expected %u", read_dtcm(bench, "result", 2), kReads);
  if (read_dtcm(bench, "cw_debug_count") != 1)
    fail("the debug entry ran %u times, expected once", read_dtcm(bench, "cw_debug_count"));
  watch.finish("replay log at its hold level");
}

}  // namespace

Register rb_replay_hold("rb_replay_hold", replay_hold, 1000000);
