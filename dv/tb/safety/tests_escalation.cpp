#include <algorithm>

#include "recovery_watch.h"

using namespace cw_tlm;

namespace {

constexpr uint32_t kBankWords = 2048;
constexpr uint32_t kDtcmWords = 4 * kBankWords;
constexpr uint32_t kReactCycles = 3000;
constexpr int kCheckBit = 64;

uint32_t bit(int source) { return 1u << source; }
uint32_t word_of(uint32_t address) { return (address - kDtcmBase) >> 3; }
uint32_t address_of(uint32_t word) { return kDtcmBase + 8 * word; }
uint32_t bank_of(uint32_t address) { return word_of(address) / kBankWords; }

// DTCM storage by word address, data in the low 64 bits and the check byte above
struct DtcmStorage {
  DesignState state;
  std::vector<size_t> index;

  bool find(bool reversed = false) {
    state.collect();
    index.assign(kDtcmWords, state.words.size());
    for (size_t i = 0; i < state.words.size(); i++) {
      const StorageWord &word = state.words[i];
      size_t at = word.name.find(".u_dtcm.gen_bank[");
      if (at == std::string::npos || word.depth != int(kBankWords) || word.width != 72) continue;
      int bank = word.name[at + 17] - '0';
      size_t row = reversed ? kBankWords - 1 - word.row : word.row;
      if (bank >= 0 && bank < 4) index[bank * kBankWords + row] = i;
    }
    for (size_t i : index)
      if (i == state.words.size()) {
        fail("vpi: DTCM storage not found");
        return false;
      }
    return true;
  }

  // Verilator can list the words of an array from its highest index, so the order is taken from
  // two words that the program load has written
  bool orient(uint32_t mode, uint32_t iterations) {
    for (bool reversed : {false, true}) {
      if (!find(reversed)) return false;
      if (uint32_t(data(symbol("mode") & ~7u) >> (8 * (symbol("mode") & 7))) == mode &&
          uint32_t(data(symbol("iterations") & ~7u) >> (8 * (symbol("iterations") & 7))) == iterations)
        return true;
    }
    fail("vpi: DTCM storage does not hold the loaded mode and iteration words");
    return false;
  }

  std::vector<uint32_t> raw(uint32_t address) const { return state.read(index[word_of(address)]); }
  uint64_t data(uint32_t address) const {
    std::vector<uint32_t> value = raw(address);
    return value[0] | uint64_t(value[1]) << 32;
  }
  std::vector<std::vector<uint32_t>> snapshot() const {
    std::vector<std::vector<uint32_t>> words(kDtcmWords);
    for (uint32_t word = 0; word < kDtcmWords; word++) words[word] = state.read(index[word]);
    return words;
  }
};

uint64_t data_of(const std::vector<uint32_t> &raw) { return raw[0] | uint64_t(raw[1]) << 32; }

// dmem_req_amo codes, zero for a plain store
enum AmoOperation { kAmoSwap = 1, kAmoAdd, kAmoXor, kAmoAnd, kAmoOr, kAmoMin, kAmoMax, kAmoMinu, kAmoMaxu };

// the word a store or AMO leaves, with the core's write data in the low bits
uint64_t merge(uint64_t old, uint32_t address, int size, int amo, uint64_t wdata) {
  int bytes = 1 << size, shift = 8 * (address & 7);
  uint64_t mask = bytes == 8 ? ~0ull : ((1ull << (8 * bytes)) - 1);
  uint64_t current = (old >> shift) & mask, operand = wdata & mask;
  auto sign = [&](uint64_t value) { return bytes == 8 ? int64_t(value) : int64_t(int32_t(uint32_t(value))); };
  uint64_t result = operand;
  switch (amo) {
    case kAmoAdd: result = current + operand; break;
    case kAmoXor: result = current ^ operand; break;
    case kAmoAnd: result = current & operand; break;
    case kAmoOr: result = current | operand; break;
    case kAmoMin: result = sign(current) < sign(operand) ? current : operand; break;
    case kAmoMax: result = sign(current) > sign(operand) ? current : operand; break;
    case kAmoMinu: result = std::min(current, operand); break;
    case kAmoMaxu: result = std::max(current, operand); break;
    default: break;
  }
  return (old & ~(mask << shift)) | ((result & mask) << shift);
}

// one DTCM store or AMO performed by the main core
struct Store {
  uint64_t cycle = 0;
  uint32_t address = 0;
  uint64_t old_data = 0;
  uint64_t new_data = 0;
};

// DTCM write seen in the storage during a rollback
struct Write {
  uint64_t cycle;
  uint32_t address;
  uint64_t data;
};

// A rollback run of the recovery program. Every DTCM store of the main core becomes an undo entry
// of the model as it is performed, with its word and the data it overwrites.
struct UnwindRun {
  Bench &bench;
  std::unique_ptr<RecoveryWatch> watch;
  DtcmStorage dtcm;
  const Probe *req_valid = nullptr, *req_ready = nullptr, *req_write = nullptr, *req_amo = nullptr;
  const Probe *req_addr = nullptr, *req_size = nullptr, *req_wdata = nullptr, *replay_port = nullptr;
  const Probe *ret_valid = nullptr, *ret_kind = nullptr, *ret_insn = nullptr;

  std::vector<Store> stores;
  size_t unchecked = 0;
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> merging;  // word, cycle of its merge write and its data
  std::map<uint32_t, std::map<uint64_t, std::vector<uint32_t>>> codewords;

  // unwind watch from the alarm on
  Recovery::RollbackResult rollback;
  Recovery::Dtcm before;
  std::map<uint32_t, uint64_t> seen;
  std::vector<Write> writes;
  uint64_t watch_from = 0;
  std::vector<std::vector<uint32_t>> at_alarm;

  // last cycle in which the replayer drove the main core's replay_active
  uint64_t replay_last = 0;

  // main core events after the first cycle of the safe state
  struct Drained {
    uint64_t cycle;
    int kind;
    uint32_t insn;
  };
  std::vector<Drained> drained;

  // RB_INTERRUPTED after the functional reset that follows an escalation in mid-rollback is
  // compared in rb_esc_reset_status, which repeats the run of rb_esc_undo_mid.
  bool reset_status = false;

  explicit UnwindRun(Bench &bench) : bench(bench) {}
  Recovery &model() { return *bench.model().recovery(); }

  bool start(uint32_t interval, uint32_t iterations, const std::function<void()> &before_run = nullptr) {
    bench.track_divergence(false);
    bench.power_on();
    bench.clear_divergence();
    if (!bench.model().recovery()) {
      fail("the design has no rollback path, so an alarm cannot roll back");
      return false;
    }
    req_valid = bench.core_signal(0, "dmem_req_valid");
    req_ready = bench.core_signal(0, "dmem_req_ready");
    req_write = bench.core_signal(0, "dmem_req_write");
    req_amo = bench.core_signal(0, "dmem_req_amo");
    req_addr = bench.core_signal(0, "dmem_req_addr");
    req_size = bench.core_signal(0, "dmem_req_size");
    req_wdata = bench.core_signal(0, "dmem_req_wdata");
    replay_port = bench.core_signal(0, "replay_active");
    ret_valid = bench.core_signal(0, "ret_valid");
    ret_kind = bench.core_signal(0, "ret_trap_kind");
    ret_insn = bench.core_signal(0, "ret_insn");
    if (!req_valid || !req_ready || !req_write || !req_amo || !req_addr || !req_size || !req_wdata || !replay_port ||
        !ret_valid || !ret_kind || !ret_insn)
      return false;

    // the stores go first, so that an entry appended in a tap cycle is below the latched position
    bench.monitors.push_back([this] {
      if (!dtcm.index.empty()) sample_stores();
    });
    watch.reset(new RecoveryWatch(bench));
    if (!watch->ready()) return false;
    model().set_performed_stores(true);
    auto fed = std::make_shared<bool>(false);
    bench.monitors.push_back([this, fed] {
      if (!bench.diverged()) {
        *fed = false;
        return;
      }
      if (*fed) return;
      *fed = true;
      bench.model().divergence(unsigned(bench.cycle() - bench.divergence_cycle()));
    });
    bench.monitors.push_back([this] { sample_unwind(); });
    bench.monitors.push_back([this] {
      if (bench.safe_state_seen() && bench.cycle() > bench.safe_state_cycle() && !bench.functional_in_reset() &&
          bench.value(ret_valid))
        drained.push_back({bench.cycle(), int(bench.value(ret_kind)), uint32_t(bench.value(ret_insn))});
    });
    bool ok = boot_program(bench, kModeRecover, [&] {
      bench.set_word(program(), "iterations", iterations);
      bench.check_write(reg(kFaultIrqEn), 2, "setup");
      bench.check_write(reg(kReactTimeout), kReactCycles, "setup");
      bench.check_write(reg(kCkptInterval), interval, "setup");
      if (before_run) before_run();
      if (!dtcm.orient(kModeRecover, iterations)) dtcm.index.clear();
    });
    if (dtcm.index.empty()) return false;
    bench.track_divergence(true);
    return ok;
  }

  void note_codeword(uint32_t address, const std::vector<uint32_t> &raw) { codewords[address][data_of(raw)] = raw; }

  void sample_stores() {
    if (bench.functional_in_reset() || !bench.model().recovery()) return;
    uint64_t cycle = bench.cycle();

    // the merge lands two cycles after the request, so its result shows three cycles after
    while (unchecked < stores.size() && stores[unchecked].cycle + 3 <= cycle) {
      const Store &store = stores[unchecked++];
      if (store.cycle + 3 != cycle) continue;
      std::vector<uint32_t> raw = dtcm.raw(store.address);
      if (data_of(raw) != store.new_data)
        fail("store to 0x%08x in cycle %lu left 0x%016lx, the merge gives 0x%016lx", store.address, store.cycle,
             data_of(raw), store.new_data);
      note_codeword(store.address, raw);
    }

    if (!bench.value(req_valid) || !bench.value(req_ready)) return;
    int amo = int(bench.value(req_amo));
    if (!bench.value(req_write) && !amo) return;
    uint32_t address = uint32_t(bench.value(req_addr));
    if (address < kDtcmBase || address >= kDtcmBase + kTcmBytes) return;
    Store store;
    store.cycle = cycle;
    store.address = address & ~7u;
    auto pending = merging.find(store.address);
    if (pending != merging.end() && pending->second.first >= cycle) {
      store.old_data = pending->second.second;
    } else {
      std::vector<uint32_t> raw = dtcm.raw(store.address);
      store.old_data = data_of(raw);
      note_codeword(store.address, raw);
    }
    store.new_data = merge(store.old_data, address, int(bench.value(req_size)), amo, bench.value(req_wdata));
    merging[store.address] = {cycle + 2, store.new_data};
    if (model().phase() != Recovery::kRunning)
      note("store to 0x%08x performed in cycle %lu, after the alarm in cycle %lu", address, cycle,
           model().rollbacks().empty() ? 0 : model().rollbacks().back().alarm_cycle);
    model().store(cycle, store.address, store.old_data);
    stores.push_back(store);
  }

  // every change of an entry word from two cycles after the alarm, and the replay port throughout
  void sample_unwind() {
    uint64_t cycle = bench.cycle();
    if (!bench.functional_in_reset() && bench.value(replay_port)) replay_last = cycle;
    if (!watch_from || cycle < watch_from) return;
    for (auto &word : seen) {
      uint64_t data = dtcm.data(word.first);
      if (data == word.second) continue;
      word.second = data;
      writes.push_back({cycle, word.first, data});
    }
  }

  // one bit of a main core register, which the state signature shows in the next cycle
  bool flip_core(int pick) {
    std::vector<Probe> &state = bench.probes().state[0];
    int found = 0;
    for (size_t i = 0; i < state.size(); i++) {
      if (state[i].name.find("regfile") == std::string::npos || state[i].width != 64) continue;
      if (found++ < pick) continue;
      bench.set_flipped();
      bench.probes().flip(0, i, 3);
      bench.top()->eval();
      return true;
    }
    fail("vpi: no 64-bit register file word found in the main core");
    return false;
  }

  // flip, wait for the model to take the alarm, then watch the entry words of the rollback
  bool alarm(int pick = 5) {
    size_t before_count = model().rollbacks().size();
    if (!flip_core(pick)) return false;
    if (!bench.run_until([&] { return model().rollbacks().size() > before_count || model().phase() == Recovery::kFailed; },
                         40, "the alarm after the flip"))
      return false;
    if (model().rollbacks().size() == before_count) {
      fail("the model escalated at the alarm instead of rolling back");
      return false;
    }
    rollback = model().rollbacks().back();
    if (bench.cycle() > rollback.alarm_cycle + 1)
      fail("the alarm in cycle %lu was taken by the model only in cycle %lu", rollback.alarm_cycle, bench.cycle());
    arm_unwind_watch();
    return true;
  }

  // The entry words hold the data of their newest store when the unwind starts. The last merge lands
  // by T+1, so the watch starts in T+2.
  void arm_unwind_watch() {
    before.clear();
    seen.clear();
    writes.clear();
    for (const Recovery::UndoEntry &entry : rollback.unwound) before[entry.address] = 0;
    for (const Store &store : stores)
      if (before.count(store.address) && store.cycle < rollback.alarm_cycle) before[store.address] = store.new_data;
    for (const auto &word : before) seen[word.first] = word.second;
    watch_from = rollback.alarm_cycle + 2;
    at_alarm = dtcm.snapshot();
  }

  // DTCM writes the model expects after the first applied entries, newest first
  std::vector<std::pair<uint32_t, uint64_t>> expected_writes(size_t applied) const {
    std::vector<std::pair<uint32_t, uint64_t>> result;
    Recovery::Dtcm current = before;
    for (size_t i = 0; i < applied && i < rollback.unwound.size(); i++) {
      const Recovery::UndoEntry &entry = rollback.unwound[i];
      if (current[entry.address] == entry.old_data) continue;
      current[entry.address] = entry.old_data;
      result.push_back({entry.address, entry.old_data});
    }
    return result;
  }

  // Entry counts whose writes, in order, are exactly the writes seen up to the given cycle. A write
  // that leaves its word unchanged cannot be seen, so several counts can fit.
  std::vector<size_t> fitting_counts(uint64_t until, size_t low, size_t high) const {
    std::vector<std::pair<uint32_t, uint64_t>> observed;
    for (const Write &write : writes)
      if (write.cycle <= until) observed.push_back({write.address, write.data});
    std::vector<size_t> counts;
    for (size_t applied = low; applied <= high && applied <= rollback.unwound.size(); applied++)
      if (expected_writes(applied) == observed) counts.push_back(applied);
    return counts;
  }

  size_t writes_until(uint64_t until) const {
    size_t count = 0;
    for (const Write &write : writes) count += write.cycle <= until;
    return count;
  }

  // entries whose write changes its word, in order
  std::vector<size_t> shown_entries() const {
    std::vector<size_t> result;
    Recovery::Dtcm current = before;
    for (size_t i = 0; i < rollback.unwound.size(); i++) {
      const Recovery::UndoEntry &entry = rollback.unwound[i];
      if (current[entry.address] == entry.old_data) continue;
      current[entry.address] = entry.old_data;
      result.push_back(i);
    }
    return result;
  }

  // the first write seen that the full unwind does not make at that place, for the failure text
  std::string first_stray(uint64_t until) const {
    std::vector<std::pair<uint32_t, uint64_t>> full = expected_writes(rollback.unwound.size());
    char text[200];
    for (size_t i = 0; i < writes.size() && writes[i].cycle <= until; i++) {
      if (i < full.size() && full[i].first == writes[i].address && full[i].second == writes[i].data) continue;
      if (i < full.size())
        snprintf(text, sizeof text, "write %zu in cycle %lu puts 0x%016lx at 0x%08x, the unwind's write %zu is 0x%016lx at "
                 "0x%08x", i, writes[i].cycle, writes[i].data, writes[i].address, i, full[i].second, full[i].first);
      else
        snprintf(text, sizeof text, "write %zu in cycle %lu puts 0x%016lx at 0x%08x, past the %zu writes of the full unwind",
                 i, writes[i].cycle, writes[i].data, writes[i].address, full.size());
      return text;
    }
    return "every write seen is one of the full unwind";
  }

  // An unwind write issued by the escalation still lands, in the cycle after it or, when it waits
  // for its bank, once the bank is free. Nothing else is written after the safe state.
  bool check_stopped(uint64_t until) {
    std::vector<Write> late;
    for (const Write &write : writes)
      if (write.cycle > bench.safe_state_cycle() + 1 && write.cycle <= until) late.push_back(write);
    if (late.size() == 1) note("one unwind write lands in cycle %lu, after safe_state in cycle %lu", late[0].cycle,
                               bench.safe_state_cycle());
    if (late.size() <= 1) return true;
    fail("%zu DTCM writes after safe_state in cycle %lu, the second to 0x%08x with 0x%016lx in cycle %lu", late.size(),
         bench.safe_state_cycle(), late[1].address, late[1].data, late[1].cycle);
    return false;
  }

  void trace_writes() const {
    if (!plusarg_number("trace_unwind", 0)) return;
    for (const Write &write : writes) note("trace: cycle %lu 0x%08x <- 0x%016lx", write.cycle, write.address, write.data);
    for (size_t i = 0; i < rollback.unwound.size(); i++)
      note("trace: entry %zu 0x%08x old 0x%016lx, before 0x%016lx", i, rollback.unwound[i].address,
           rollback.unwound[i].old_data, before.at(rollback.unwound[i].address));
  }

  // The DTCM equals the model's image after some count of entries: the entry words by data and by
  // a codeword they held before with the same data, every other word bit for bit as at the alarm.
  // Words in planted are compared by data only, because the scrubber may have corrected them.
  bool check_dtcm(const char *when, const Recovery::Dtcm &expected, const std::vector<uint32_t> &planted = {}) {
    bool ok = true;
    std::vector<std::vector<uint32_t>> now = dtcm.snapshot();
    for (uint32_t word = 0; word < kDtcmWords && ok; word++) {
      uint32_t address = address_of(word);
      bool scrubbed = std::find(planted.begin(), planted.end(), address) != planted.end();
      auto it = expected.find(address);
      if (it == expected.end()) {
        if (scrubbed ? data_of(now[word]) != data_of(at_alarm[word]) : now[word] != at_alarm[word]) {
          fail("%s: DTCM word 0x%08x holds 0x%016lx, unchanged since the alarm it held 0x%016lx", when, address,
               data_of(now[word]), data_of(at_alarm[word]));
          ok = false;
        }
        continue;
      }
      if (data_of(now[word]) != it->second) {
        fail("%s: DTCM word 0x%08x holds 0x%016lx, the model expects 0x%016lx", when, address, data_of(now[word]),
             it->second);
        ok = false;
        continue;
      }
      if (scrubbed) continue;
      auto known = codewords.find(address);
      if (known == codewords.end() || !known->second.count(it->second)) {
        fail("%s: no codeword of 0x%08x with data 0x%016lx was seen before, so the check bits cannot be compared", when,
             address, it->second);
        ok = false;
      } else if (known->second.at(it->second) != now[word]) {
        fail("%s: DTCM word 0x%08x holds data 0x%016lx with check byte 0x%02x, torn from its codeword with 0x%02x",
             when, address, it->second, now[word][2] & 0xFF, known->second.at(it->second)[2] & 0xFF);
        ok = false;
      }
    }
    return ok;
  }

  // STATUS.REPLAY and the replayer's port stay clear from the given cycle on
  void check_replay(const char *when, uint64_t from) {
    uint32_t status = bench.read(reg(kStatus));
    if (status & (1u << kStatusReplay)) fail("%s: STATUS 0x%08x with REPLAY set", when, status);
    if (replay_last >= from)
      fail("%s: replay_active high at the main core in cycle %lu, replay must not run from cycle %lu", when,
           replay_last, from);
  }

  // fault bits, the safe state and a halted main core, with bits the model cannot know masked
  void check_escalation(uint32_t wanted, const char *what, uint32_t ignore = 0) {
    bench.run(20);
    if (!bench.safe_state_seen()) fail("%s: no safe_state", what);
    uint32_t status = bench.read(reg(kFaultStatus));
    if ((status & wanted) != wanted) fail("%s: FAULT_STATUS 0x%05x lacks 0x%05x", what, status, wanted & ~status);
    Bench::Result result = bench.access(false, reg(kFaultStatus));
    if ((result.data & ~ignore) != (result.expected_data & ~ignore))
      fail("%s: FAULT_STATUS 0x%05x, the model expects 0x%05x", what, result.data, result.expected_data);
    bench.check_read(reg(kFaultFirst), what);
    if (!(bench.read(reg(kStatus)) & (1u << 5))) fail("%s: STATUS.SAFE_STATE clear", what);
    bench.run(200);
    check_drain(what);
    watch->finish(what);
  }

  // The halted main core enters no trap but still completes what is in execute, memory and writeback,
  // so at most three events follow the first cycle of the safe state. A divide among them can take
  // about 66 cycles.
  void check_drain(const char *what) {
    uint64_t start = bench.safe_state_cycle();
    for (const Drained &event : drained)
      note("%s: main core event of kind %d, insn 0x%08x, in cycle %lu after safe_state in cycle %lu", what, event.kind,
           event.insn, event.cycle, start);
    if (drained.size() > 3)
      fail("%s: main core reported %zu events after safe_state in cycle %lu, the last in cycle %lu", what,
           drained.size(), start, drained.back().cycle);
    for (const Drained &event : drained)
      if (event.kind != Recovery::kRetire) {
        fail("%s: main core entered a trap of kind %d in cycle %lu, safe_state since %lu", what, event.kind,
             event.cycle, start);
        break;
      }
  }

  // Functional reset after the safe state. The domain leaves reset on the third edge after rst_n
  // rises, and a window read of an entry word is set up in that first cycle.
  void reset_and_check(const char *what, const Recovery::Dtcm &expected, uint64_t replay_from,
                       const std::vector<uint32_t> &planted = {}, uint32_t ignore = 0) {
    std::vector<std::vector<uint32_t>> held = dtcm.snapshot();
    size_t written = writes.size();
    size_t retired = drained.size();
    uint32_t address = rollback.unwound.empty() ? kDtcmBase : rollback.unwound[0].address;
    uint64_t data = expected.count(address) ? expected.at(address) : dtcm.data(address);
    bench.rst_assert();
    bench.run(6);
    bench.rst_release();
    uint64_t first = bench.cycle() + 3;
    Bench::Result result = bench.access(false, kApbDtcm + (address - kDtcmBase), 0, 0xF, first);
    if (bench.functional_release_cycle() != first)
      fail("%s: functional reset released in cycle %lu, expected %lu", what, bench.functional_release_cycle(), first);
    if (result.error || result.data != uint32_t(data))
      fail("%s: window read of 0x%08x in the first cycle after the reset gave 0x%08x%s, expected 0x%08x", what,
           address, result.data, result.error ? " PSLVERR" : "", uint32_t(data));
    bench.run(300);
    if (writes.size() != written)
      fail("%s: DTCM word 0x%08x written in cycle %lu, after the safe state", what, writes[written].address,
           writes[written].cycle);
    if (drained.size() != retired)
      fail("%s: main core retired insn 0x%08x in cycle %lu, halted in the safe state since %lu", what,
           drained[retired].insn, drained[retired].cycle, bench.safe_state_cycle());
    std::vector<std::vector<uint32_t>> now = dtcm.snapshot();
    for (uint32_t word = 0; word < kDtcmWords; word++) {
      bool scrubbed = std::find(planted.begin(), planted.end(), address_of(word)) != planted.end();
      if (scrubbed ? data_of(now[word]) == data_of(held[word]) : now[word] == held[word]) continue;
      fail("%s: DTCM word 0x%08x changed across the functional reset, 0x%016lx to 0x%016lx", what, address_of(word),
           data_of(held[word]), data_of(now[word]));
      break;
    }
    if (!bench.top()->safe_state) fail("%s: safe_state low after the functional reset", what);
    Bench::Result status = bench.access(false, reg(kFaultStatus));
    uint32_t interrupted = bit(cw_tlm::kFaultRbInterrupted);
    if (!reset_status && ((status.data ^ status.expected_data) & interrupted)) {
      note("%s: RB_INTERRUPTED %s, the model %s", what, status.data & interrupted ? "set" : "clear",
           status.expected_data & interrupted ? "sets it" : "leaves it clear");
      ignore |= interrupted;
    }
    if ((status.data & ~ignore) != (status.expected_data & ~ignore))
      fail("%s: FAULT_STATUS 0x%05x, the model expects 0x%05x", what, status.data, status.expected_data);
    check_replay(what, replay_from);
  }
};

// lowest bit position at which a stored word holds the given 64-bit value, or -1
int data_shift(const std::vector<uint32_t> &data, int width, uint64_t value) {
  for (int at = 0; at + 64 <= width; at++) {
    uint64_t found = 0;
    for (int i = 0; i < 64; i++) found |= uint64_t(data[(at + i) / 32] >> ((at + i) % 32) & 1) << i;
    if (found == value) return at;
  }
  return -1;
}

// A double error in an undo entry in the middle of the entries to unwind. The unwind writes back
// exactly the entries newer than it and stops (rule 3).
void undo_mid_case(Bench &bench, bool reset_status) {
  UnwindRun run(bench);
  run.reset_status = reset_status;
  if (!run.start(1024, 2000)) return;
  DesignState &state = run.dtcm.state;
  std::vector<size_t> rows = state.arrays_of_depth(256);
  if (rows.empty()) {
    fail("vpi: no array of 256 words found for the undo log");
    return;
  }

  // 44 entries after a validation, before the next device access forces a checkpoint
  uint32_t count = run.model().checkpoint_count();
  if (!bench.run_until([&] { return run.model().checkpoint_count() >= count + 2; }, 100000, "two checkpoints")) return;
  count = run.model().checkpoint_count();
  size_t live = run.model().undo_live();
  if (!bench.run_until([&] { return run.model().undo_live() >= live + 44; }, 20000, "44 undo entries")) return;
  if (run.model().checkpoint_count() != count || run.model().tap_pending()) {
    fail("a checkpoint was taken while the entries were counted");
    return;
  }

  // the entry about 16 from the newest, found in the log storage by its old data
  size_t age = 16, row = rows.size();
  for (; age < 30 && row == rows.size(); age++) {
    uint64_t old = run.stores[run.stores.size() - 1 - age].old_data;
    size_t same = 0;
    for (size_t i = 0; i < 44; i++) same += run.stores[run.stores.size() - 1 - i].old_data == old;
    if (same != 1) continue;
    size_t found = 0;
    for (size_t i : rows)
      if (data_shift(state.read(i), state.words[i].width, old) >= 0) {
        row = i;
        found++;
      }
    if (found != 1) row = rows.size();
  }
  if (row == rows.size()) {
    fail("vpi: no undo row holding the old data of one of the entries 16 to 29 from the newest");
    return;
  }
  age--;
  note("double error in %s[%zu], the entry %zu from the newest of %zu live", state.words[row].name.c_str(),
       state.words[row].row, age, run.model().undo_live());
  bench.set_flipped({"u_recovery_formal_chk.a_unwind_steady"},
                    "the entry is dropped, so the write after the one before it is missing until the "
                    "escalation shows");
  state.flip(row, 0);
  state.flip(row, 1);
  bench.top()->eval();
  run.model().flip_undo(age, 2);
  if (!run.alarm()) return;

  const Recovery::RollbackResult &rollback = run.rollback;
  if (rollback.applied_min != rollback.applied_max || rollback.applied_min >= rollback.unwound.size()) {
    fail("the model does not stop the unwind at a known entry (%zu to %zu of %zu)", rollback.applied_min,
         rollback.applied_max, rollback.unwound.size());
    return;
  }
  size_t bad = rollback.applied_min;
  note("alarm in cycle %lu, %zu entries to unwind, the uncorrectable one is entry %zu from the newest",
       rollback.alarm_cycle, rollback.unwound.size(), bad);
  if (!bench.run_until([&] { return bench.safe_state_seen(); }, 1000, "the escalation")) return;
  if (bench.safe_state_cycle() < rollback.alarm_cycle + 2 || bench.safe_state_cycle() > rollback.alarm_cycle + 400)
    fail("safe_state in cycle %lu, alarm in cycle %lu", bench.safe_state_cycle(), rollback.alarm_cycle);
  bench.run(30);
  uint64_t settled = bench.cycle();

  std::vector<size_t> counts = run.fitting_counts(settled, 0, rollback.unwound.size());
  bool exact = std::find(counts.begin(), counts.end(), bad) != counts.end();
  run.trace_writes();
  run.check_stopped(settled);
  if (!exact) {
    size_t seen = run.writes_until(settled);
    std::string fit = counts.empty() ? "no newest-first prefix" : "the newest " + std::to_string(counts.front());
    fail("%zu DTCM writes seen by cycle %lu fit %s of the %zu entries, expected the %zu newer than the uncorrectable "
         "one (%zu writes), %s",
         seen, settled, fit.c_str(), rollback.unwound.size(), bad, run.expected_writes(bad).size(),
         run.first_stray(settled).c_str());
  }
  Recovery::Dtcm expected = Recovery::unwind(run.before, rollback.unwound, bad);
  run.check_dtcm("safe state", expected);
  run.check_replay("safe state", rollback.alarm_cycle);
  run.check_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultLogUncorr), "uncorrectable undo entry in mid-unwind");
  run.check_dtcm("safe state, 200 cycles on", expected);
  run.reset_and_check("functional reset after the safe state", expected, rollback.alarm_cycle);
}

void undo_uncorrectable_mid(Bench &bench) { undo_mid_case(bench, false); }
void reset_status(Bench &bench) { undo_mid_case(bench, true); }

// A second fault right at the resume is an alarm in the recovery window (rule 1). The unwind is
// over by then, and the stores re-executed before the halt repeat those of the first run.
void window_after_unwind(Bench &bench) {
  UnwindRun run(bench);
  if (!run.start(256, 2000)) return;
  if (!bench.run_until([&] { return run.watch->taps.size() >= 3; }, 100000, "three checkpoints")) return;
  bench.run(150);

  bool flipped = false;
  uint64_t resume = 0;
  run.watch->on_resume = [&](uint64_t cycle) {
    resume = cycle;
    flipped = run.flip_core(9);
  };
  if (!run.alarm()) return;
  const Recovery::RollbackResult &rollback = run.rollback;
  size_t entries = rollback.unwound.size();
  size_t performed = run.stores.size();
  note("alarm in cycle %lu, %zu entries to unwind", rollback.alarm_cycle, entries);
  if (!bench.run_until([&] { return flipped; }, 2000, "the resume")) return;
  if (!bench.run_until([&] { return bench.safe_state_seen(); }, 100, "the escalation")) return;
  bench.run(30);

  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != 1)
    fail("the model escalates by rule %d, expected rule 1", escalations.empty() ? 0 : escalations[0].rule);
  uint64_t second = bench.model().alarm_cycle();
  if (bench.safe_state_cycle() < second + 1 || bench.safe_state_cycle() > second + 2)
    fail("safe_state in cycle %lu, expected in cycles %lu to %lu", bench.safe_state_cycle(), second + 1, second + 2);
  const Recovery::RollbackResult &after = run.model().rollbacks().back();
  if (after.applied_min != entries || after.applied_max != entries)
    fail("the model applies %zu to %zu of %zu entries, expected all", after.applied_min, after.applied_max, entries);

  // writes by the unwind before the resume, then the re-executed stores
  run.trace_writes();
  std::vector<size_t> counts = run.fitting_counts(resume, entries, entries);
  if (counts.empty())
    fail("%zu DTCM writes before the resume in cycle %lu are not the %zu writes of the full unwind, %s",
         run.writes_until(resume), resume, run.expected_writes(entries).size(), run.first_stray(resume).c_str());
  Recovery::Dtcm expected = Recovery::unwind(run.before, rollback.unwound, entries);
  size_t again = run.stores.size() - performed;
  std::vector<Store> original;
  for (size_t i = entries; i > 0; i--) original.push_back(run.stores[performed - i]);
  note("resume in cycle %lu, %zu stores re-executed before the halt", resume, again);
  for (size_t i = 0; i < again; i++) {
    const Store &store = run.stores[performed + i];
    if (i >= original.size() || original[i].address != store.address || original[i].new_data != store.new_data) {
      fail("re-executed store %zu writes 0x%016lx to 0x%08x, unlike the first run", i, store.new_data, store.address);
      return;
    }
    expected[store.address] = store.new_data;
  }

  // replay may run from the resume, and stops with the escalation
  uint64_t stop = escalations.empty() ? bench.safe_state_cycle() : escalations[0].cycle + 1;
  run.check_dtcm("safe state", expected);
  run.check_replay("safe state", stop);
  run.check_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbWindow), "alarm in the recovery window");
  run.check_dtcm("safe state, 200 cycles on", expected);
  run.reset_and_check("functional reset after the safe state", expected, stop);
}

// The cycle limit passes while the unwind is held off by scrub write-backs on its bank (rule 2).
// An interrupt handler's frame puts a stretch of bank 3 entries among the bank 0 entries. The
// scrubber runs during that stretch on bank 0 words with a check bit flipped, so its write-backs
// are in flight when the unwind comes back to bank 0, and the count is moved up to the limit while
// that write waits. How many entries are written back depends on that timing.
void limit_in_unwind(Bench &bench) {
  UnwindRun run(bench);
  if (!run.start(4096, 4000, [&] { bench.check_write(reg(kScrubInterval), 0, "setup"); })) return;
  DesignState &state = run.dtcm.state;
  const std::string suffix = ".u_rb_ctl.count_q";
  size_t count_word = state.words.size();
  for (size_t i = 0; i < state.words.size(); i++) {
    const std::string &name = state.words[i].name;
    if (name.size() > suffix.size() && name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0)
      count_word = i;
  }
  if (count_word == state.words.size()) {
    fail("vpi: no storage word named *.u_rb_ctl.count_q");
    return;
  }

  // An interrupt early in the 32 iterations between two device stores, which force checkpoints. The
  // program stores twice an iteration.
  uint32_t count = run.model().checkpoint_count();
  if (!bench.run_until([&] { return run.model().checkpoint_count() > count + 1; }, 200000, "two checkpoints")) return;
  count = run.model().checkpoint_count();
  size_t live = run.model().undo_live();
  if (!bench.run_until([&] { return run.model().undo_live() >= live + 10; }, 2000, "10 undo entries")) return;
  bool taken = false;
  run.watch->on_retire = [&](uint64_t, const Recovery::Event &event) {
    if (event.kind == Recovery::kInterrupt) {
      taken = true;
      bench.irq_ext = 0;
    }
  };
  bench.irq_ext = 1;
  if (!bench.run_until([&] { return taken; }, 200, "the interrupt")) return;
  live = run.model().undo_live();
  if (!bench.run_until([&] { return run.model().undo_live() >= live + 64; }, 2000, "the frame and 30 more undo entries"))
    return;
  if (run.model().checkpoint_count() != count || run.model().tap_pending()) {
    fail("a checkpoint was taken after the interrupt");
    return;
  }
  if (!run.alarm()) return;
  const Recovery::RollbackResult &rollback = run.rollback;
  size_t high = 0, low = rollback.unwound.size();
  for (size_t i = 0; i < rollback.unwound.size(); i++)
    if (bank_of(rollback.unwound[i].address) == 3) {
      low = std::min(low, i);
      high = i + 1;
    }
  if (low >= high) {
    fail("no bank 3 entry among the %zu entries to unwind", rollback.unwound.size());
    return;
  }
  note("alarm in cycle %lu, %zu entries to unwind, entries %zu to %zu on bank 3", rollback.alarm_cycle,
       rollback.unwound.size(), low, high - 1);

  // A check bit flipped in the first 64 words of bank 0, so that every scrub read there is followed
  // by a write-back. The flips leave the data alone.
  std::vector<uint32_t> planted;
  for (uint32_t word = 0; word < 64; word++) {
    planted.push_back(address_of(word));
    state.flip(run.dtcm.index[word], kCheckBit);
  }
  bench.top()->eval();

  // Entry i is written in cycle base + i while nothing holds the unwind back. The scrubber starts a
  // quarter into the bank 3 stretch and is still on bank 0 when the unwind comes back to it.
  if (!bench.run_until([&] { return !run.writes.empty(); }, 400, "the first unwind write")) return;
  std::vector<size_t> shown = run.shown_entries();
  uint64_t base = run.writes[0].cycle - shown[0];
  size_t next = high;
  while (next < rollback.unwound.size() && std::find(shown.begin(), shown.end(), next) == shown.end()) next++;
  if (next == rollback.unwound.size()) {
    fail("no entry after the bank 3 stretch changes its word");
    return;
  }
  Bench::Result scrub = bench.access(true, reg(kCtrl), 3, 0xF, base + low + (high - low) / 4);
  if (scrub.error) fail("CTRL write to start the scrubber answered PSLVERR");
  if (!bench.run_until([&] { return bench.cycle() >= base + next; }, 400, "the end of the bank 3 stretch")) return;
  size_t written = 0;
  for (const Write &write : run.writes) written += write.address == rollback.unwound[next].address;
  if (written) {
    fail("entry %zu written back in time, the unwind was not held off after the bank 3 stretch", next);
    return;
  }

  // the count moved to the limit while the write of entry next waits
  std::vector<uint32_t> value = state.read(count_word);
  uint64_t skip = kRecoveryLimit > value[0] ? kRecoveryLimit - value[0] : 0;
  bench.set_flipped({"u_rb_ctl_chk.a_halt_counted", "u_recovery_formal_chk.l_phase_count"},
                    "they count the halted cycles themselves and see the written count jump");
  state.write(count_word, {kRecoveryLimit});
  bench.top()->eval();
  run.model().skip_counted_cycles(skip);
  note("entry %zu due in cycle %lu and held off, count moved from %u to %u in cycle %lu", next, base + next, value[0],
       kRecoveryLimit, bench.cycle());
  if (!bench.run_until([&] { return bench.safe_state_seen(); }, 40, "the escalation")) return;
  bench.run(30);
  uint64_t settled = bench.cycle();

  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != 2) {
    fail("the model escalates by rule %d, expected rule 2", escalations.empty() ? 0 : escalations[0].rule);
    return;
  }
  if (bench.safe_state_cycle() < escalations[0].cycle || bench.safe_state_cycle() > escalations[0].cycle + 4)
    fail("safe_state in cycle %lu, expected within 4 cycles of the model's escalation in cycle %lu",
         bench.safe_state_cycle(), escalations[0].cycle);
  const Recovery::RollbackResult &stopped = run.model().rollbacks().back();
  const Recovery::UndoEntry &waiting = rollback.unwound[next];
  uint64_t landed = 0;
  for (const Write &write : run.writes)
    if (!landed && write.address == waiting.address && write.data == waiting.old_data) landed = write.cycle;
  std::vector<size_t> counts = run.fitting_counts(settled, stopped.applied_min, stopped.applied_max);
  std::string held = landed ? std::to_string(landed - base - next) + " cycles late" : "never written";
  note("escalation in cycle %lu, %zu writes seen, entry %zu %s, counts %s", escalations[0].cycle,
       run.writes_until(settled), next, held.c_str(),
       counts.empty() ? "none" : (std::to_string(counts.front()) + " to " + std::to_string(counts.back())).c_str());
  run.trace_writes();
  if (counts.empty()) {
    fail("the %zu DTCM writes seen are no newest-first prefix of the %zu entries (at most %zu by the escalation), %s",
         run.writes_until(settled), stopped.unwound.size(), stopped.applied_max, run.first_stray(settled).c_str());
    return;
  }
  if (run.check_stopped(settled) && counts.front() >= stopped.unwound.size())
    fail("every entry written back before the limit");
  Recovery::Dtcm expected = Recovery::unwind(run.before, stopped.unwound, counts.front());
  run.check_dtcm("safe state", expected, planted);
  run.check_replay("safe state", rollback.alarm_cycle);
  run.check_escalation(bit(cw_tlm::kFaultEscalated) | bit(cw_tlm::kFaultRbLimit), "cycle limit in mid-unwind", bit(cw_tlm::kFaultTcmCorr));
  run.check_dtcm("safe state, 200 cycles on", expected, planted);
  run.reset_and_check("functional reset after the safe state", expected, rollback.alarm_cycle, planted,
                      bit(cw_tlm::kFaultTcmCorr));
}

Register rb_esc_undo_mid("rb_esc_undo_mid", undo_uncorrectable_mid, 600000);
Register rb_esc_window("rb_esc_window", window_after_unwind, 600000);
Register rb_esc_limit("rb_esc_limit", limit_in_unwind, 800000);
Register rb_esc_reset_status("rb_esc_reset_status", reset_status, 600000);

}  // namespace
