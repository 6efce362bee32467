#include "rollback_run.h"

#include <algorithm>

using namespace cw_tlm;

RollbackRun::~RollbackRun() {
  bench.monitors.clear();
  bench.axi().on_request = nullptr;
}

bool RollbackRun::start(ProgramMode mode, const std::function<void()> &before_run) {
  bench.monitors.clear();
  bench.axi().clear_end();
  bench.axi().clear_log();
  bench.track_divergence(false);
  bench.power_on();
  bench.clear_divergence();
  if (!bench.model().recovery()) {
    fail("the design has no rollback path, so an alarm cannot roll back");
    return false;
  }
  watch.reset(new RecoveryWatch(bench));
  if (!watch->ready()) return false;

  // the first divergence of each stretch goes to the model with its age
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
  axi_issued.clear();
  register_writes.clear();
  register_reads.clear();
  bench.axi().on_request = [this](bool, uint32_t address, int, uint64_t, uint64_t) { axi_issued[address]++; };

  bool ok = boot_program(bench, mode, [&] {
    bench.check_write(reg(kFaultIrqEn), 2, "setup");
    bench.check_write(reg(kReactTimeout), 3000, "setup");
    bench.check_write(reg(kCkptInterval), 256, "setup");
    if (before_run) before_run();
  });
  bench.track_divergence(true);
  return ok;
}

bool RollbackRun::watch_registers() {
  if (state.words.empty()) state.collect();
  std::string scope;
  for (const StorageWord &word : state.words) {
    size_t at = word.name.find(".u_regs.");
    if (at != std::string::npos) {
      scope = word.name.substr(0, at + 7);
      break;
    }
  }
  std::vector<vpiHandle> port;
  for (const char *leaf : {"reg0_req_valid", "reg0_req_ready", "reg0_req_write", "reg0_req_addr"}) {
    std::string name = scope + "." + leaf;
    vpiHandle handle = scope.empty() ? nullptr : vpi_handle_by_name(const_cast<char *>(name.c_str()), nullptr);
    if (!handle) {
      fail("vpi: register block port %s not found", scope.empty() ? leaf : name.c_str());
      return false;
    }
    port.push_back(handle);
  }
  bench.monitors.push_back([this, port] {
    auto value = [](vpiHandle handle) {
      s_vpi_value read;
      read.format = vpiIntVal;
      vpi_get_value(handle, &read);
      return uint32_t(read.value.integer);
    };
    if (!value(port[0]) || !value(port[1])) return;
    (value(port[2]) ? register_writes : register_reads)[value(port[3])]++;
  });
  return true;
}

bool RollbackRun::flip_gpr(int core, int index, int bit) {
  std::string name = bench.probes().scope[core] + ".u_regfile.rf_gpr[" + std::to_string(index) + "]";
  std::vector<Probe> &probes = bench.probes().state[core];
  for (size_t i = 0; i < probes.size(); i++) {
    if (probes[i].name != name) continue;
    bench.set_flipped();
    bench.probes().flip(core, i, bit);
    bench.top()->eval();
    return true;
  }
  fail("vpi: no register file word %s", name.c_str());
  return false;
}

bool RollbackRun::alarm() {
  size_t before = model().rollbacks().size();
  if (!flip_gpr(0, 26, 3)) return false;
  if (!bench.run_until([&] { return bench.diverged(); }, 20, "a divergent output after the flip")) return false;
  return bench.run_until(
      [&] { return model().rollbacks().size() > before || model().phase() == Recovery::kFailed; }, 40,
      "the alarm after the flip");
}

bool RollbackRun::wait_first_retirement() {
  if (model().rollbacks().empty()) return false;
  return bench.run_until(
      [&] { return model().rollbacks().back().first_retire_cycle || model().phase() == Recovery::kFailed; }, 2000,
      "the first retirement after the rollback");
}

void RollbackRun::expect_recovered(const char *what) {
  if (bench.safe_state_seen()) {
    fail("%s: safe_state in cycle %lu, FAULT_STATUS 0x%05x", what, bench.safe_state_cycle(),
         bench.read(reg(kFaultStatus)));
    return;
  }
  if (!model().escalations().empty())
    fail("%s: the model escalates by rule %d (%s)", what, model().escalations()[0].rule,
         model().escalations()[0].reason.c_str());
  bench.check_read(reg(kFaultStatus), what);
  bench.check_read(reg(kFaultFirst), what);
  bench.check_read(reg(kRollbackCount), what);
  bench.check_read(reg(kCorrCount), what);
  if (bench.check_read(reg(kLastRecovery), what)) {
    uint32_t recovery = bench.read(reg(kLastRecovery));
    if (recovery > kRecoveryLimit) fail("%s: recovery time %u cycles, above 400", what, recovery);
  }
  bench.check_write(reg(kFaultAck), 1, "FAULT_ACK");
  bench.check_write(reg(kFaultStatus), 1u << cw_tlm::kFaultRecovered, "clear RECOVERED");
}

void RollbackRun::expect_escalation(uint32_t wanted, const char *what) {
  bench.run(20);
  if (!bench.safe_state_seen()) fail("%s: no safe_state", what);
  uint32_t status = bench.read(reg(kFaultStatus));
  if ((status & wanted) != wanted) fail("%s: FAULT_STATUS 0x%05x lacks 0x%05x", what, status, wanted & ~status);
  bench.check_read(reg(kFaultStatus), what);
  bench.check_read(reg(kFaultFirst), what);
  if (!(bench.read(reg(kStatus)) & (1u << 5))) fail("%s: STATUS.SAFE_STATE clear", what);

  // the cores stay halted
  uint64_t retired = watch->last_retire;
  bench.run(200);
  if (bench.safe_state_seen() && watch->last_retire > std::max(retired, bench.safe_state_cycle() + 10))
    fail("%s: main core retired in cycle %lu, safe_state since %lu", what, watch->last_retire,
         bench.safe_state_cycle());
}

void RollbackRun::expect_issued(const std::map<uint32_t, int> &wanted, const char *what) {
  for (const auto &item : wanted) {
    auto it = axi_issued.find(item.first);
    int seen = it == axi_issued.end() ? 0 : it->second;
    if (seen != item.second)
      fail("%s: %d AXI requests to 0x%08x, expected %d", what, seen, item.first, item.second);
  }
  uint64_t total = 0;
  for (const auto &item : axi_issued) total += item.second;
  for (const auto &item : register_writes) total += item.second;
  for (const auto &item : register_reads) total += item.second;
  if (total != model().bus_transactions())
    fail("%s: %lu requests on AXI and at the register block against %lu commits of the model", what, total,
         model().bus_transactions());
  for (size_t i = 0; i < model().violations().size() && i < 5; i++)
    fail("%s: model rule broken at %s", what, model().violations()[i].c_str());
}
