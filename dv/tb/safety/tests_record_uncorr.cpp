#include <string>
#include <vector>

#include "rollback_run.h"

using namespace cw_tlm;

namespace {

constexpr uint32_t kSecondLoad = kSlowBase + 8;

// cycles from the re-presentation of the load to the flip, well past its compare wait and commit
constexpr int kPastCommit = 20;

int address_shift(const std::vector<uint32_t> &data, int width, uint32_t address) {
  for (int at = 0; at + 32 <= width; at++) {
    uint64_t low = data[at / 32] >> (at % 32);
    if (at % 32 && at / 32 + 1 < int(data.size())) low |= uint64_t(data[at / 32 + 1]) << (32 - at % 32);
    if (uint32_t(low) == address) return at;
  }
  return -1;
}

// The request word is the record flop that holds the address of the load. Only the record's own
// storage qualifies, because the gate keeps a plain copy of the presented request as well.
bool find_request_word(RollbackRun &run, uint32_t address, size_t &word, int &shift) {
  run.state.collect();
  for (size_t i : run.state.plain_registers()) {
    const std::string &name = run.state.words[i].name;
    if (name.find(".g_record.") == std::string::npos || name.compare(name.size() - 2, 2, "_q") != 0) continue;
    int at = address_shift(run.state.read(i), run.state.words[i].width, address);
    if (at < 0) continue;
    word = i;
    shift = at;
    return true;
  }
  fail("vpi: no gate record flop holding 0x%08x", address);
  return false;
}

// The second slow load is committed, and an alarm follows while its AXI response is outstanding.
// The rollback arms the record, and the re-executed load is matched against it and waits at the
// gate for that response. Bits of the request word are flipped during this wait. Two bits
// escalate by rule 5 before the load is answered, and one bit is corrected and reported.
void after_commit(Bench &bench, int bits) {
  RollbackRun run(bench);
  if (!run.start(kModeSlowLoads)) return;
  const Probe *dev_valid = bench.core_signal(0, "dev_req_valid");
  const Probe *dev_addr = bench.core_signal(0, "dev_req_addr");
  const Probe *dev_rsp = bench.core_signal(0, "dev_rsp_valid");
  if (!dev_valid || !dev_addr || !dev_rsp) {
    fail("vpi: device port of the main core not found");
    return;
  }

  if (!bench.run_until([&] { return run.axi_issued.count(kSecondLoad) > 0; }, 40000, "the second slow load on AXI"))
    return;
  bench.run(1);

  // responses and answers to the core from the alarm on
  int responses = 0, answers = 0;
  uint64_t presented = 0;
  bool last_valid = true;
  bench.monitors.push_back([&] {
    Vcw_dcls_top *top = bench.top();
    if (top->axi_rvalid && top->axi_rready) responses++;
    if (bench.value(dev_rsp)) answers++;
    bool valid = bench.value(dev_valid);
    if (valid && !last_valid && !run.watch->resumes.empty() && uint32_t(bench.value(dev_addr)) == kSecondLoad)
      presented = bench.cycle();
    last_valid = valid;
  });
  if (!run.alarm()) return;
  if (!run.model().rollbacks().back().record_armed) fail("the model did not arm the record for the rollback");

  if (!bench.run_until([&] { return presented != 0; }, 2000, "the re-executed load at the gate")) return;
  bench.run(kPastCommit);
  if (responses || answers) {
    fail("the load was answered (%d AXI responses, %d answers) before the flip, %d cycles after it was presented",
         responses, answers, kPastCommit);
    return;
  }

  size_t word = 0;
  int shift = 0;
  if (!find_request_word(run, kSecondLoad, word, shift)) return;
  std::vector<uint32_t> before = run.state.read(word);
  bench.set_flipped();
  for (int b = 0; b < bits; b++) run.state.flip(word, shift + 4 + b);
  bench.top()->eval();
  if (run.state.read(word) == before) {
    fail("%s does not keep a flip", run.state.words[word].name.c_str());
    return;
  }
  run.model().flip_request(bits);
  note("%d bits of %s flipped %d cycles after the re-executed load was presented", bits,
       run.state.words[word].name.c_str(), kPastCommit);

  if (bits == 2) {
    bench.run_until([&] { return bench.safe_state_seen(); }, 2000, "the escalation");
    const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
    if (escalations.empty() || escalations[0].rule != 5)
      fail("the model escalates by rule %d, expected rule 5", escalations.empty() ? 0 : escalations[0].rule);
    uint32_t status = bench.read(reg(kFaultStatus));
    if (status & (1u << cw_tlm::kFaultRbMismatch))
      fail("FAULT_STATUS 0x%05x has RB_MISMATCH for an uncorrectable record", status);
    uint32_t wanted = (1u << cw_tlm::kFaultEscalated) | (1u << cw_tlm::kFaultLogUncorr);
    run.expect_escalation(wanted, "uncorrectable record after the commit");
    if (answers) fail("the load was answered %d times over an uncorrectable record", answers);
    run.expect_issued({{kSlowBase, 1}, {kSecondLoad, 1}, {kEndAddr, 0}}, "uncorrectable record after the commit");
    return;
  }

  if (!run.wait_first_retirement()) return;
  bench.run(10);
  if (!(bench.read(reg(kFaultStatus)) & (1u << cw_tlm::kFaultLogCorr)))
    fail("no LOG_CORR for the corrected request word");
  run.expect_recovered("corrected record after the commit");
  bench.run_until([&] { return bench.axi().end_seen() || bench.safe_state_seen(); }, 40000, "the end of the program");
  bench.run(1000);
  run.expect_issued({{kSlowBase, 1}, {kSecondLoad, 1}, {kEndAddr, 1}}, "corrected record after the commit");
}

void uncorr_after_commit(Bench &bench) { after_commit(bench, 2); }
void corr_after_commit(Bench &bench) { after_commit(bench, 1); }

Register rb_record_uncorr_after_commit("rb_record_uncorr_after_commit", uncorr_after_commit, 400000);
Register rb_record_corr_after_commit("rb_record_corr_after_commit", corr_after_commit, 400000);

}  // namespace
