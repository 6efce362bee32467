#include <string>
#include <vector>

#include "rollback_run.h"

using namespace cw_tlm;

namespace {

uint32_t bit(int source) { return 1u << source; }

// a design signal by its path below the top module
vpiHandle design_signal(Bench &bench, const char *path) {
  std::string scope = bench.probes().scope[0];
  size_t at = scope.find("cw_dcls_top");
  std::string top = at == std::string::npos ? std::string("cw_dcls_top") : scope.substr(0, at + 11);
  for (const std::string &prefix : {std::string(), std::string("TOP.")}) {
    std::string name = prefix + top + "." + path;
    vpiHandle handle = vpi_handle_by_name(const_cast<char *>(name.c_str()), nullptr);
    if (handle) return handle;
  }
  fail("vpi: %s.%s not found", top.c_str(), path);
  return nullptr;
}

uint32_t level(vpiHandle handle) {
  s_vpi_value read;
  read.format = vpiIntVal;
  vpi_get_value(handle, &read);
  return uint32_t(read.value.integer);
}

// Cycles from the flip of a main core register to the fall of rst_n that puts the alarm in the
// quiesce cycle. The flip shows in the state signature one cycle later, the alarm follows four
// cycles after that, and the quiesce cycle is the third after the fall of rst_n.
constexpr int kFlipToReset = 2;

// An alarm raised in the quiesce cycle of a functional reset starts a rollback that the reset cuts
// off at the next edge. The reset is asserted after the alarm, so RB_INTERRUPTED must be set.
void alarm_in_quiesce(Bench &bench) {
  RollbackRun run(bench);
  if (!run.start(kModeRecover)) return;
  vpiHandle quiesce = design_signal(bench, "func_quiesce");
  vpiHandle start = design_signal(bench, "g_recovery.u_recovery.u_rb_ctl.start");
  if (!quiesce || !start) return;
  if (!bench.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints")) return;
  bench.run(200);

  uint64_t start_cycle = 0, quiesce_cycle = 0;
  bench.monitors.push_back([&] {
    if (!start_cycle && level(start)) start_cycle = bench.cycle();
    if (!quiesce_cycle && level(quiesce)) quiesce_cycle = bench.cycle();
  });
  if (!run.flip_gpr(0, 26, 3)) return;
  bench.run(kFlipToReset);
  bench.rst_assert();
  bench.run(6);
  bench.rst_release();
  bench.run(8);
  note("rollback start in cycle %lu, first quiesce cycle %lu", start_cycle, quiesce_cycle);
  if (!start_cycle || start_cycle != quiesce_cycle) {
    fail("setup: the rollback started in cycle %lu, not in the quiesce cycle %lu", start_cycle, quiesce_cycle);
    return;
  }

  // the ALARM report is made in the quiesce cycle and is ignored
  Bench::Result status = bench.access(false, reg(kFaultStatus));
  if (!(status.data & bit(kFaultRbInterrupted)))
    fail("FAULT_STATUS 0x%05x without RB_INTERRUPTED after a rollback started in the quiesce cycle", status.data);
  if (status.data & bit(cw_tlm::kFaultAlarm))
    fail("FAULT_STATUS 0x%05x has ALARM for an alarm reported in the quiesce cycle", status.data);
  if (status.data != status.expected_data)
    fail("FAULT_STATUS after the reset is 0x%05x, the model expects 0x%05x", status.data, status.expected_data);
  bench.check_read(reg(kAlarmCount), "ALARM_COUNT after an alarm in the quiesce cycle");
  if (!bench.top()->safe_state) fail("safe_state low after a rollback cut by the functional reset");
}

// The first retirement after the resume falls in the quiesce cycle of a functional reset, so the
// rollback completes one cycle before the reset is asserted, and RB_INTERRUPTED must stay clear.
// A first run measures the cycles from the resume to that retirement, and a second run, the same
// up to the resume, asserts rst_n to match.
void complete_in_quiesce(Bench &bench) {
  uint64_t resume_to_complete = 0;
  for (int pass = 0; pass < 2; pass++) {
    RollbackRun run(bench);
    if (!run.start(kModeRecover)) return;
    vpiHandle quiesce = design_signal(bench, "func_quiesce");
    vpiHandle complete = design_signal(bench, "g_recovery.u_recovery.u_rb_ctl.complete");
    if (!quiesce || !complete) return;
    if (!bench.run_until([&] { return run.watch->taps.size() >= 2; }, 50000, "two checkpoints")) return;
    bench.run(200);

    uint64_t complete_cycle = 0, quiesce_cycle = 0;
    bench.monitors.push_back([&] {
      if (!complete_cycle && level(complete)) complete_cycle = bench.cycle();
      if (!quiesce_cycle && level(quiesce)) quiesce_cycle = bench.cycle();
    });
    if (!run.alarm()) return;
    if (!bench.run_until([&] { return !run.watch->resumes.empty(); }, 2000, "the resume")) return;
    uint64_t resume = run.watch->resumes.back();

    if (pass == 0) {
      if (!bench.run_until([&] { return complete_cycle != 0; }, 2000, "the first retirement after the resume")) return;
      resume_to_complete = complete_cycle - resume;
      continue;
    }

    if (resume + resume_to_complete < bench.cycle() + 3) {
      fail("setup: the first retirement %lu cycles after the resume leaves no room for the reset",
           resume_to_complete);
      return;
    }
    bench.run(resume + resume_to_complete - 3 - bench.cycle());
    bench.rst_assert();
    bench.run(6);
    bench.rst_release();
    bench.run(8);
    note("rollback complete in cycle %lu, first quiesce cycle %lu", complete_cycle, quiesce_cycle);
    if (!complete_cycle || complete_cycle != quiesce_cycle) {
      fail("setup: the rollback completed in cycle %lu, not in the quiesce cycle %lu", complete_cycle, quiesce_cycle);
      return;
    }

    uint32_t status = bench.read(reg(kFaultStatus));
    if (status & bit(kFaultRbInterrupted))
      fail("FAULT_STATUS 0x%05x has RB_INTERRUPTED for a rollback completed before the reset", status);
    bench.check_read(reg(kFaultStatus), "FAULT_STATUS after the reset");
  }
}

Register rb_alarm_in_quiesce("rb_alarm_in_quiesce", alarm_in_quiesce, 30000);
Register rb_complete_in_quiesce("rb_complete_in_quiesce", complete_in_quiesce, 60000);

}  // namespace
