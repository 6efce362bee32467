#include <algorithm>
#include <cstdlib>
#include <string>

#include "rollback_run.h"

using namespace cw_tlm;

uint32_t read_dtcm(Bench &bench, const char *name, int index);

namespace {

constexpr uint32_t kSecondLoad = kSlowBase + 8;

struct StateBit {
  size_t word;
  int bit;
};

// the gate record as found from outside: its request word and the bits its retirement changes
struct RecordState {
  size_t request = 0;
  int address_at = -1;
  std::vector<StateBit> presence;
  std::vector<std::string> names;
  bool found = false;
};

int address_shift(const std::vector<uint32_t> &data, int width, uint32_t address) {
  for (int at = 0; at + 32 <= width; at++) {
    uint64_t low = data[at / 32] >> (at % 32);
    if (at % 32 && at / 32 + 1 < int(data.size())) low |= uint64_t(data[at / 32 + 1]) << (32 - at % 32);
    if (uint32_t(low) == address) return at;
  }
  return -1;
}

// a flop keeps a bit written through vpi until the next edge, a combinational reg does not
bool keeps_flip(RollbackRun &run, size_t word, int bit) {
  std::vector<uint32_t> old = run.state.read(word);
  run.state.flip(word, bit);
  run.bench.top()->eval();
  bool kept = run.state.read(word) != old;
  run.state.write(word, old);
  run.bench.top()->eval();
  return kept;
}

std::string scope_of(const std::string &name) { return name.substr(0, name.rfind('.')); }

// The request word holds the address of the first slow load from its commit on. The presence
// bits are those of the record's own flops that change when a later validation retires it.
RecordState find_record(RollbackRun &run) {
  RecordState record;
  Bench &bench = run.bench;
  run.state.collect();
  std::vector<size_t> plain = run.state.plain_registers();
  DesignState::Snapshot before = run.state.snapshot(plain);

  if (!bench.run_until([&] { return run.axi_issued.count(kSlowBase) > 0; }, 20000, "the first slow load on AXI"))
    return record;
  bench.run(2);
  DesignState::Snapshot committed = run.state.snapshot(plain);
  bench.run(10);
  std::vector<size_t> moving = changed_words(committed, run.state.snapshot(plain), plain);
  std::vector<size_t> holding;
  for (size_t i : changed_words(before, committed, plain)) {
    if (std::find(moving.begin(), moving.end(), i) != moving.end()) continue;
    int at = address_shift(committed[i], run.state.words[i].width, kSlowBase);
    if (at >= 0 && keeps_flip(run, i, at)) holding.push_back(i);
  }

  // a flop of the record first, then any record word, by the naming rule of the RTL
  auto word_rank = [&](size_t i) {
    const std::string &name = run.state.words[i].name;
    bool flop = name.size() > 2 && name.compare(name.size() - 2, 2, "_q") == 0;
    return (flop ? 2 : 0) + (name.find("rec") != std::string::npos ? 1 : 0);
  };
  std::stable_sort(holding.begin(), holding.end(), [&](size_t a, size_t b) { return word_rank(a) > word_rank(b); });
  if (holding.empty()) {
    fail("vpi: no flop holding 0x%08x after its commit", kSlowBase);
    return record;
  }
  record.request = holding[0];
  record.address_at = address_shift(committed[holding[0]], run.state.words[holding[0]].width, kSlowBase);
  std::string scope = scope_of(run.state.words[record.request].name);
  std::vector<size_t> own;
  for (size_t i : plain) {
    const std::string &name = run.state.words[i].name;
    if (scope_of(name) == scope && name.size() > 2 && name.compare(name.size() - 2, 2, "_q") == 0) own.push_back(i);
  }

  // the tap after the load retired is validated next and retires the record
  uint64_t retired = 0;
  run.watch->on_retire = [&](uint64_t cycle, const Recovery::Event &event) {
    if (event.device && !retired) retired = cycle;
  };
  if (!bench.run_until([&] { return retired != 0; }, 20000, "the retirement of the first slow load")) return record;
  run.watch->on_retire = nullptr;
  size_t taps = run.watch->taps.size();
  uint32_t validated = run.model().checkpoint_count();
  if (!bench.run_until([&] { return run.watch->taps.size() > taps; }, 20000, "a tap after the load")) return record;
  DesignState::Snapshot present = run.state.snapshot(own);
  if (!bench.run_until([&] { return run.model().checkpoint_count() > validated; }, 40, "the validation of the tap"))
    return record;
  bench.run(3);
  DesignState::Snapshot absent = run.state.snapshot(own);

  for (size_t i : changed_words(present, absent, own)) {
    for (int bit = 0; bit < run.state.words[i].width; bit++) {
      if (!((present[i][bit / 32] ^ absent[i][bit / 32]) >> (bit % 32) & 1)) continue;
      if (keeps_flip(run, i, bit)) record.presence.push_back({i, bit});
    }
  }
  if (record.presence.empty()) {
    fail("vpi: no flop of %s changes when the record retires", scope.c_str());
    return record;
  }

  // A one-bit flop of its own is the presence, and otherwise the valid bit is taken to be the
  // highest bit of the request word outside its address field. That bit comes first, for the
  // serial wrap, and check bits come last.
  auto bit_rank = [&](const StateBit &bit) {
    if (bit.word != record.request) return run.state.words[bit.word].width == 1 ? 1000 : -1;
    bool address = bit.bit >= record.address_at && bit.bit < record.address_at + 32;
    return address ? 0 : 100 + bit.bit;
  };
  std::stable_sort(record.presence.begin(), record.presence.end(),
                   [&](const StateBit &a, const StateBit &b) { return bit_rank(a) > bit_rank(b); });
  std::string listed;
  for (const StateBit &bit : record.presence)
    listed += " " + run.state.words[bit.word].name.substr(scope.size() + 1) + "[" + std::to_string(bit.bit) + "]";
  note("request word %s, address at bit %d, presence bits:%s", run.state.words[record.request].name.c_str(),
       record.address_at, listed.c_str());
  record.found = true;
  return record;
}

// Each flip is a whole program run, so by default only the valid bit and the last check bit are
// flipped. CW_PRESENCE_ALL=1 flips every presence bit; the gate unit test flips every request
// word bit in any case.
std::vector<size_t> picks(size_t count) {
  const char *all = std::getenv("CW_PRESENCE_ALL");
  std::vector<size_t> chosen;
  for (size_t i = 0; i < count; i++)
    if ((all && std::string(all) == "1") || i == 0 || i + 1 == count) chosen.push_back(i);
  return chosen;
}

void flip_bits(RollbackRun &run, const std::vector<StateBit> &bits) {
  run.bench.set_flipped();
  for (const StateBit &bit : bits) run.state.flip(bit.word, bit.bit);
  run.bench.top()->eval();
}

std::string describe(RollbackRun &run, const std::vector<StateBit> &bits) {
  std::string text;
  for (const StateBit &bit : bits)
    text += (text.empty() ? "" : " and ") + run.state.words[bit.word].name + "[" + std::to_string(bit.bit) + "]";
  return text;
}

enum Access { kLoad, kStore, kRegisterStore };

// the record state found by a run of the slow loads, checked by name in each later run
RecordState discover(Bench &bench) {
  RollbackRun run(bench);
  if (!run.start(kModeSlowLoads)) return RecordState();
  RecordState record = find_record(run);
  if (!record.found) return record;
  record.names.push_back(run.state.words[record.request].name);
  for (const StateBit &bit : record.presence) record.names.push_back(run.state.words[bit.word].name);
  return record;
}

bool same_record(RollbackRun &run, const RecordState &record) {
  run.state.collect();
  for (size_t i = 0; i < record.names.size(); i++) {
    size_t word = i ? record.presence[i - 1].word : record.request;
    if (word >= run.state.words.size() || run.state.words[word].name != record.names[i]) {
      fail("vpi: %s is not where the first run found it", record.names[i].c_str());
      return false;
    }
  }
  return true;
}

// A present record loses presence right after its commit, and the rollback then targets the
// record's own checkpoint. Bits in error in the request word: one is corrected and the access is
// answered from the record, two escalate by rule 5. The register store is committed about 150
// cycles before the forced checkpoint of the register load that follows it.
void present_record(Bench &bench, Access access, int bits) {
  RecordState record = discover(bench);
  if (!record.found) return;

  std::vector<size_t> chosen = bits == 1 ? picks(record.presence.size()) : std::vector<size_t>{0};
  for (size_t pick : chosen) {
    RollbackRun run(bench);
    if (!run.start(access == kRegisterStore ? kModeRegister : kModeSlowLoads)) return;
    if (!same_record(run, record)) return;
    if (access == kRegisterStore && !run.watch_registers()) return;

    // the flipped bits: one presence bit, or two bits of the request word
    std::vector<StateBit> flipped = {record.presence[pick]};
    if (bits == 2) {
      for (const StateBit &bit : record.presence)
        if (bit.word == record.request) {
          flipped = {bit};
          break;
        }
      int other = record.address_at + 4;
      if (flipped[0].word == record.request && flipped[0].bit == other) other++;
      flipped.push_back({record.request, other});
    }

    uint32_t address = access == kLoad ? kSecondLoad : access == kStore ? kEndAddr : kRegsBase + kScrubInterval;
    if (access == kRegisterStore) {
      if (!bench.run_until([&] { return run.register_writes.count(kScrubInterval) > 0; }, 40000,
                           "the register store at the register block"))
        return;
    } else if (!bench.run_until([&] { return run.axi_issued.count(address) > 0; }, 40000, "the access on AXI")) {
      return;
    }
    bench.run(1);
    std::vector<std::vector<uint32_t>> before;
    for (const StateBit &bit : flipped) before.push_back(run.state.read(bit.word));
    flip_bits(run, flipped);
    run.model().flip_request(bits);
    note("%s flipped after the commit of the access to 0x%08x", describe(run, flipped).c_str(), address);
    bench.run(2);
    for (size_t i = 0; i < flipped.size(); i++)
      if (run.state.read(flipped[i].word) == before[i])
        fail("%s written again two cycles after the flip", run.state.words[flipped[i].word].name.c_str());
    if (!run.alarm()) return;
    if (!run.model().rollbacks().back().record_armed) fail("the model did not arm the record for the rollback");

    if (bits == 2) {
      bench.run_until([&] { return bench.safe_state_seen(); }, 2000, "the escalation");
      const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
      if (escalations.empty() || escalations[0].rule != 5)
        fail("the model escalates by rule %d, expected rule 5", escalations.empty() ? 0 : escalations[0].rule);

      // the arm follows the unwind and the restore, and safe_state the report by one cycle
      const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
      if (!rollback.flush_cycle) {
        fail("uncorrectable request word: no flush after the alarm in cycle %lu", rollback.alarm_cycle);
      } else if (bench.safe_state_seen()) {
        uint64_t arm = Recovery::arm_cycle(rollback);
        note("uncorrectable request word: flush in cycle %lu, %zu entries to unwind, arm no earlier than cycle %lu, "
             "safe_state in cycle %lu",
             rollback.flush_cycle, rollback.unwound.size(), arm, bench.safe_state_cycle());
        if (bench.safe_state_cycle() <= arm)
          fail("uncorrectable request word: safe_state in cycle %lu, not after the earliest arm in cycle %lu",
               bench.safe_state_cycle(), arm);
      }
      uint32_t wanted = (1u << cw_tlm::kFaultEscalated) | (1u << cw_tlm::kFaultLogUncorr);
      run.expect_escalation(wanted, "uncorrectable request word");
      run.expect_issued({{kSlowBase, 1}, {address, 1}}, "uncorrectable request word");
      return;
    }
    if (!run.wait_first_retirement()) return;
    bench.run(10);
    if (!(bench.read(reg(kFaultStatus)) & (1u << cw_tlm::kFaultLogCorr)))
      fail("no LOG_CORR for the corrected request word");
    run.expect_recovered("presence bit flipped in a present record");
    bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 40000, "the end of the program");
    bench.run(1000);
    if (access != kRegisterStore) {
      run.expect_issued({{kSlowBase, 1}, {kSecondLoad, 1}, {kEndAddr, 1}}, "presence bit flipped in a present record");
      continue;
    }
    run.expect_issued({{kEndAddr, 1}}, "presence bit flipped in a present register store record");
    int writes = run.register_writes[kScrubInterval], reads = run.register_reads[kScrubInterval];
    if (writes != 1 || reads != 2)
      fail("%d writes and %d reads of SCRUB_INTERVAL at the register block, expected 1 and 2", writes, reads);
    if (read_dtcm(bench, "result", 0) != 0x1234 || read_dtcm(bench, "result", 2) != 0x1234)
      fail("SCRUB_INTERVAL read back as 0x%x and 0x%x, expected 0x1234", read_dtcm(bench, "result", 0),
           read_dtcm(bench, "result", 2));
  }
}

void presence_load(Bench &bench) { present_record(bench, kLoad, 1); }
void presence_store(Bench &bench) { present_record(bench, kStore, 1); }
void presence_register(Bench &bench) { present_record(bench, kRegisterStore, 1); }
void request_double(Bench &bench) { present_record(bench, kLoad, 2); }

// A retired record must stay absent. The end store's record is retired by the next validation,
// and its first presence bit, the one in the request word when there is one, is flipped once the
// serial number has come round to the record's tag after 256 more validations, so a record that
// came back would be armed and met by an event that is not the store. Every other bit of the
// store, and every bit of the second slow load, is flipped right after the retirement, which
// leaves the rollback target and the tag apart.
void retired_record(Bench &bench, Access access) {
  RecordState record = discover(bench);
  if (!record.found) return;

  for (size_t pick : picks(record.presence.size())) {
    RollbackRun run(bench);
    if (!run.start(kModeSlowLoads)) return;
    if (!same_record(run, record)) return;
    uint32_t address = access == kLoad ? kSecondLoad : kEndAddr;
    uint64_t retired = 0;
    run.watch->on_retire = [&](uint64_t cycle, const Recovery::Event &event) {
      if (event.device && run.axi_issued.count(address)) retired = cycle;
    };
    if (!bench.run_until([&] { return retired != 0; }, 40000, "the retirement of the access")) return;
    uint32_t tag = run.model().newest_serial();
    uint32_t validated = run.model().checkpoint_count();
    bool wrap = access == kStore && pick == 0;
    uint32_t rounds = wrap ? 256 : 1;
    if (!bench.run_until([&] { return run.model().checkpoint_count() >= validated + rounds; }, 1000000,
                         wrap ? "the serial number back at the record's tag" : "the retirement of the record"))
      return;
    uint32_t serial = run.model().newest_serial();
    if (wrap && serial != tag) {
      fail("serial number %u after 256 validations, the record's tag is %u", serial, tag);
      return;
    }
    bench.run(3);
    flip_bits(run, {record.presence[pick]});
    run.model().flip_request(1);
    note("%s flipped in the retired record of the access to 0x%08x, tag %u, newest serial %u",
         describe(run, {record.presence[pick]}).c_str(), address, tag, serial);
    bench.run(4);
    if (!run.alarm()) return;
    if (run.model().rollbacks().back().record_armed) fail("the model armed a retired record");
    if (!run.wait_first_retirement()) return;
    bench.run(10);
    if (!(bench.read(reg(kFaultStatus)) & (1u << cw_tlm::kFaultLogCorr)))
      fail("no LOG_CORR for the corrected request word");
    run.expect_recovered("presence bit flipped in a retired record");
    bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 40000, "the end of the program");
    bench.run(1000);
    run.expect_issued({{kSlowBase, 1}, {kSecondLoad, 1}, {kEndAddr, 1}}, "presence bit flipped in a retired record");
  }
}

void retired_load(Bench &bench) { retired_record(bench, kLoad); }
void retired_store(Bench &bench) { retired_record(bench, kStore); }

Register rb_record_presence_load("rb_record_presence_load", presence_load, 1000000);
Register rb_record_presence_store("rb_record_presence_store", presence_store, 1000000);
Register rb_record_presence_register("rb_record_presence_register", presence_register, 1000000);
Register rb_record_presence_retired_load("rb_record_presence_retired_load", retired_load, 1000000);
Register rb_record_presence_retired_store("rb_record_presence_retired_store", retired_store, 8000000);
Register rb_record_request_double("rb_record_request_double", request_double, 400000);

}  // namespace
