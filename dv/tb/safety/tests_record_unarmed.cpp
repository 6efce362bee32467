#include <string>
#include <vector>

#include "rollback_run.h"

using namespace cw_tlm;

namespace {

constexpr uint32_t kSecondLoad = kSlowBase + 8;

// request word fields after the address: size, write and privilege, then the tag
constexpr int kTagShift = 32 + 2 + 1 + 1;
// Tag bit 7 is changed, because the serial numbers of the next taps lie close to the target's.
constexpr int kTagBit = 7;

size_t word_named(RollbackRun &run, const char *suffix) {
  run.state.collect();
  std::string end(suffix);
  for (size_t i = 0; i < run.state.words.size(); i++) {
    const std::string &name = run.state.words[i].name;
    if (name.size() >= end.size() && name.compare(name.size() - end.size(), end.size(), end) == 0) return i;
  }
  fail("vpi: no storage word named *%s", suffix);
  return run.state.words.size();
}

// check byte column of a record data bit, as in the record mismatch test
uint32_t secded_column(int bit) {
  int index = 0;
  for (uint32_t value = 0; value < 256; value++)
    if (__builtin_popcount(value) == 3 && index++ == bit) return value;
  uint32_t pattern = 0x1F;
  for (int i = index; i < bit; i++) pattern = ((pattern << 1) | (pattern >> 7)) & 0xFF;
  return pattern;
}

// One tag bit of the request word changed together with its check bits, so the record still
// exists with a valid code and belongs to no checkpoint that a rollback can target.
bool retag(RollbackRun &run, size_t request, size_t check, int shift) {
  std::vector<uint32_t> data = run.state.read(request);
  std::vector<uint32_t> code = run.state.read(check);
  int bit = shift + kTagShift + kTagBit;
  data[bit / 32] ^= 1u << (bit % 32);
  code[0] ^= secded_column(bit);
  run.bench.set_flipped({"u_gate_formal_chk.a_rec_view"},
                        "the checker keeps the committed tag, so it sees the stored one differ");
  run.state.write(request, data);
  run.state.write(check, code);
  run.bench.top()->eval();
  run.model().replace_record_tag(run.model().newest_serial() ^ (1u << kTagBit));
  return true;
}

// The second slow load is committed and waits for its AXI response. Two bits of the record's write
// data word are flipped, then a core flip rolls back to the load's own checkpoint. With its tag
// intact the record is armed and the data word escalates by rule 5 at the arm. With the tag changed
// the record exists but is not armed, its data is never read to answer an access, and the load is
// issued again as a new access once the first response is in.
void data_double(Bench &bench, bool armed) {
  RollbackRun run(bench);
  if (!run.start(kModeSlowLoads)) return;
  if (!bench.run_until([&] { return run.axi_issued.count(kSecondLoad) > 0; }, 40000, "the second slow load on AXI"))
    return;
  bench.run(2);

  size_t request = word_named(run, ".u_gate.g_record.u_rec.rec_req_q");
  size_t check = word_named(run, ".u_gate.g_record.u_rec.rec_req_check_q");
  size_t wdata = word_named(run, ".u_gate.g_record.u_rec.rec_wdata_q");
  size_t valid = word_named(run, ".u_gate.g_record.u_rec.rec_valid");
  size_t single = word_named(run, ".u_gate.g_record.u_rec.rec_single");
  size_t uncorr = word_named(run, ".u_gate.g_record.u_rec.rec_double");
  size_t none = run.state.words.size();
  if (request == none || check == none || wdata == none || valid == none || single == none || uncorr == none) return;

  std::vector<uint32_t> stored = run.state.read(request);
  int shift = -1;
  for (int at = 0; at + 32 <= run.state.words[request].width && shift < 0; at++) {
    uint64_t low = stored[at / 32] >> (at % 32);
    if (at % 32 && at / 32 + 1 < int(stored.size())) low |= uint64_t(stored[at / 32 + 1]) << (32 - at % 32);
    if (uint32_t(low) == kSecondLoad) shift = at;
  }
  if (shift < 0) {
    fail("vpi: %s does not hold 0x%08x", run.state.words[request].name.c_str(), kSecondLoad);
    return;
  }

  if (!armed) {
    retag(run, request, check, shift);
    bench.run(3);
    if (!(run.state.read(valid)[0] & 1) || (run.state.read(single)[0] & 1) || (run.state.read(uncorr)[0] & 1)) {
      fail("the changed request word does not decode as a present record without error");
      return;
    }
  }

  // two data bits
  std::vector<uint32_t> before = run.state.read(wdata);
  bench.set_flipped();
  run.state.flip(wdata, 9);
  run.state.flip(wdata, 10);
  bench.top()->eval();
  if (run.state.read(wdata) == before) {
    fail("%s does not keep a flip", run.state.words[wdata].name.c_str());
    return;
  }
  run.model().flip_record(2);
  note("two bits of %s flipped, record %s", run.state.words[wdata].name.c_str(),
       armed ? "tagged with the load's checkpoint" : "with tag bit 7 changed");

  if (!run.alarm()) return;
  const Recovery::RollbackResult &rollback = run.model().rollbacks().back();
  if (rollback.record_armed != armed)
    fail("the model %s the record, expected it %s", rollback.record_armed ? "armed" : "did not arm",
         armed ? "armed" : "not armed");

  if (armed) {
    bench.run_until([&] { return bench.safe_state_seen(); }, 2000, "the escalation");
    const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
    if (escalations.empty() || escalations[0].rule != 5) {
      fail("the model escalates by rule %d, expected rule 5", escalations.empty() ? 0 : escalations[0].rule);
      return;
    }
    if (bench.safe_state_cycle() != bench.model().safe_state_cycle())
      fail("safe_state in cycle %lu, the model's escalation at the arm gives %lu", bench.safe_state_cycle(),
           bench.model().safe_state_cycle());
    uint32_t status = bench.read(reg(kFaultStatus));
    if (status & (1u << cw_tlm::kFaultRbMismatch)) fail("FAULT_STATUS 0x%05x has RB_MISMATCH for an uncorrectable record", status);
    run.expect_escalation((1u << cw_tlm::kFaultEscalated) | (1u << cw_tlm::kFaultLogUncorr), "uncorrectable data word, armed record");
    run.expect_issued({{kSlowBase, 1}, {kSecondLoad, 1}, {kEndAddr, 0}}, "uncorrectable data word, armed record");
    return;
  }

  if (!run.wait_first_retirement()) return;
  bench.run(10);
  uint64_t arm = Recovery::arm_cycle(run.model().rollbacks().back());
  if (bench.safe_state_seen())
    fail("safe_state in cycle %lu, an escalation in cycle %lu with the record arm decision in cycle %lu", bench.safe_state_cycle(),
         bench.safe_state_cycle() - 1, arm);
  uint32_t status = bench.read(reg(kFaultStatus));
  uint32_t fatal = (1u << cw_tlm::kFaultEscalated) | (1u << cw_tlm::kFaultLogUncorr) | (1u << cw_tlm::kFaultRbMismatch);
  if (status & fatal) fail("FAULT_STATUS 0x%05x has 0x%05x for a record that is not armed", status, status & fatal);
  run.expect_recovered("uncorrectable data word, record not armed");
  bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 40000, "the end of the program");
  bench.run(1000);
  if (bench.safe_state_seen()) fail("safe_state in cycle %lu", bench.safe_state_cycle());
  run.expect_issued({{kSlowBase, 1}, {kSecondLoad, 2}, {kEndAddr, 1}}, "uncorrectable data word, record not armed");
}

void unarmed_data_double(Bench &bench) { data_double(bench, false); }
void armed_data_double(Bench &bench) { data_double(bench, true); }

Register rb_record_unarmed_data_double("rb_record_unarmed_data_double", unarmed_data_double, 400000);
Register rb_record_armed_data_double("rb_record_armed_data_double", armed_data_double, 400000);

}  // namespace
