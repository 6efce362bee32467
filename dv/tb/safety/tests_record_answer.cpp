#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "rollback_run.h"

using namespace cw_tlm;

namespace {

constexpr uint32_t kSecondLoad = kSlowBase + 8;
constexpr uint32_t kGateReplay = 3;
constexpr int kPastCommit = 20;
constexpr int kBetweenFlips = 10;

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

bool flip_word(RollbackRun &run, size_t word, int first, int bits) {
  std::vector<uint32_t> before = run.state.read(word);
  run.bench.set_flipped();
  for (int b = 0; b < bits; b++) run.state.flip(word, first + b);
  run.bench.top()->eval();
  if (run.state.read(word) == before) {
    fail("%s does not keep a flip", run.state.words[word].name.c_str());
    return false;
  }
  return true;
}

// The second slow load is committed, and an alarm follows while its response is outstanding. The
// re-executed load is matched against the armed record and waits at the gate for that response.
// Returns once the load is at the gate again, with its answers to the core counted from the alarm.
bool armed_wait(RollbackRun &run, int &answers, uint64_t &answered) {
  Bench &bench = run.bench;
  if (!run.start(kModeSlowLoads)) return false;
  const Probe *dev_valid = bench.core_signal(0, "dev_req_valid");
  const Probe *dev_addr = bench.core_signal(0, "dev_req_addr");
  const Probe *dev_rsp = bench.core_signal(0, "dev_rsp_valid");
  if (!dev_valid || !dev_addr || !dev_rsp) {
    fail("vpi: device port of the main core not found");
    return false;
  }
  if (!bench.run_until([&] { return run.axi_issued.count(kSecondLoad) > 0; }, 40000, "the second slow load on AXI"))
    return false;
  bench.run(1);

  // presentation cycle and the last device request level, kept with the monitor
  auto seen = std::make_shared<std::pair<uint64_t, bool>>(0, true);
  answers = 0;
  answered = 0;
  bench.monitors.push_back([&run, &answers, &answered, seen, dev_valid, dev_addr, dev_rsp] {
    if (run.bench.value(dev_rsp) && !answers++) answered = run.bench.cycle();
    bool valid = run.bench.value(dev_valid);
    if (valid && !seen->second && !run.watch->resumes.empty() && uint32_t(run.bench.value(dev_addr)) == kSecondLoad)
      seen->first = run.bench.cycle();
    seen->second = valid;
  });
  if (!run.alarm()) return false;
  if (!run.model().rollbacks().back().record_armed) {
    fail("the model did not arm the record for the rollback");
    return false;
  }
  return bench.run_until([&] { return seen->first != 0; }, 2000, "the re-executed load at the gate");
}

// The response reaches the record, and request word bits are flipped in the cycle in which the gate
// sees the response in the record, which is before the load is answered. Two bits escalate by
// rule 5 and the load is not answered, one bit is reported as LOG_CORR.
void flip_at_answer(Bench &bench, int bits) {
  RollbackRun run(bench);
  int answers = 0;
  uint64_t answered = 0;
  if (!armed_wait(run, answers, answered)) return;
  size_t state = word_named(run, ".u_gate.gate_state_q");
  size_t done = word_named(run, ".u_gate.g_record.u_rec.rec_done");
  size_t request = word_named(run, ".u_gate.g_record.u_rec.rec_req_q");
  if (request >= run.state.words.size() || state >= run.state.words.size() || done >= run.state.words.size())
    return;

  if (!bench.run_until([&] { return run.state.read(state)[0] == kGateReplay && (run.state.read(done)[0] & 1); }, 2000,
                       "the response in the record of the matched load"))
    return;
  if (answers) {
    fail("the load was answered %d times before the response reached the record", answers);
    return;
  }
  if (!flip_word(run, request, 4, bits)) return;
  run.model().flip_request(bits);
  note("%d bits of %s flipped in cycle %lu, before the load is answered", bits,
       run.state.words[request].name.c_str(), bench.cycle());

  if (bits == 2) {
    bench.run_until([&] { return bench.safe_state_seen() || answers > 0; }, 2000, "the escalation or the answer");
    bench.run(5);
    if (answers) fail("the load was answered in cycle %lu over an uncorrectable request word", answered);
    const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
    if (escalations.empty() || escalations[0].rule != 5)
      fail("the model escalates by rule %d, expected rule 5", escalations.empty() ? 0 : escalations[0].rule);
    uint32_t wanted = (1u << cw_tlm::kFaultEscalated) | (1u << cw_tlm::kFaultLogUncorr);
    run.expect_escalation(wanted, "uncorrectable record at the answer");
    return;
  }

  if (!run.wait_first_retirement()) return;
  bench.run(10);
  if (!(bench.read(reg(kFaultStatus)) & (1u << cw_tlm::kFaultLogCorr)))
    fail("no LOG_CORR for the request word corrected before the answer in cycle %lu", answered);
  run.expect_recovered("corrected record at the answer");
}

// Two words of the record go into error one after the other while the matched load waits for its
// response, first the request word and then the write data word. Each is a corrected word of its
// own, so each is reported once and CORR_COUNT counts two cycles.
void two_corrected(Bench &bench) {
  RollbackRun run(bench);
  int answers = 0;
  uint64_t answered = 0;
  if (!armed_wait(run, answers, answered)) return;
  size_t request = word_named(run, ".u_gate.g_record.u_rec.rec_req_q");
  size_t wdata = word_named(run, ".u_gate.g_record.u_rec.rec_wdata_q");
  if (request >= run.state.words.size() || wdata >= run.state.words.size()) return;
  uint32_t corrected = bench.read(reg(kCorrCount));

  bench.run(kPastCommit);
  if (answers) {
    fail("the load was answered %d times before the flips", answers);
    return;
  }
  if (!flip_word(run, request, 4, 1)) return;
  run.model().flip_request(1);
  bench.run(kBetweenFlips);
  if (!flip_word(run, wdata, 9, 1)) return;
  run.model().flip_record(1);
  note("one bit of %s, then %d cycles later one bit of %s", run.state.words[request].name.c_str(), kBetweenFlips,
       run.state.words[wdata].name.c_str());

  if (!run.wait_first_retirement()) return;
  bench.run(10);
  uint32_t counted = bench.read(reg(kCorrCount)) - corrected;
  if (counted != 2) fail("CORR_COUNT advanced by %u for two corrected record words, expected 2", counted);
  run.expect_recovered("two corrected record words");
}

// A second alarm after the resume and before the re-executed load is committed escalates by rule 1,
// and the record stays armed in the gate. A later flip of one request word bit is not a read to
// answer an access, so it is not reported.
void corr_after_escalation(Bench &bench) {
  RollbackRun run(bench);
  if (!run.start(kModeSlowLoads)) return;
  if (!bench.run_until([&] { return run.axi_issued.count(kSecondLoad) > 0; }, 40000, "the second slow load on AXI"))
    return;
  bench.run(1);
  if (!run.alarm()) return;
  if (!bench.run_until([&] { return !run.watch->resumes.empty(); }, 2000, "the resume")) return;
  if (!run.flip_gpr(0, 26, 3)) return;
  if (!bench.run_until([&] { return bench.safe_state_seen(); }, 2000, "the escalation")) return;
  const std::vector<Recovery::Escalation> &escalations = run.model().escalations();
  if (escalations.empty() || escalations[0].rule != 1)
    fail("the model escalates by rule %d, expected rule 1", escalations.empty() ? 0 : escalations[0].rule);
  bench.run(20);
  uint32_t corrected = bench.read(reg(kCorrCount));

  size_t request = word_named(run, ".u_gate.g_record.u_rec.rec_req_q");
  size_t state = word_named(run, ".u_gate.gate_state_q");
  size_t armed = word_named(run, ".u_gate.g_record.replay_armed_q");
  if (request >= run.state.words.size() || state >= run.state.words.size() || armed >= run.state.words.size()) return;
  note("gate state %u, record armed %u after the escalation", run.state.read(state)[0], run.state.read(armed)[0]);
  if (!flip_word(run, request, 4, 1)) return;
  run.model().flip_request(1);
  bench.run(20);
  uint32_t counted = bench.read(reg(kCorrCount)) - corrected;
  if (counted) fail("CORR_COUNT advanced by %u for a record word flipped after the escalation", counted);
  bench.check_read(reg(kFaultStatus), "record flipped after the escalation");
}

void uncorr_at_answer(Bench &bench) { flip_at_answer(bench, 2); }
void corr_at_answer(Bench &bench) { flip_at_answer(bench, 1); }

Register rb_record_uncorr_at_answer("rb_record_uncorr_at_answer", uncorr_at_answer, 400000);
Register rb_record_corr_at_answer("rb_record_corr_at_answer", corr_at_answer, 400000);
Register rb_record_two_corrected("rb_record_two_corrected", two_corrected, 400000);
Register rb_record_corr_after_escalation("rb_record_corr_after_escalation", corr_after_escalation, 400000);

}  // namespace
