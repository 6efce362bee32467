#pragma once

#include "recovery_watch.h"

// A run of the safety program with the recovery model fed from the main core. Monitors and
// callbacks are dropped with the run, so one test can hold several runs in turn.
class RollbackRun {
 public:
  explicit RollbackRun(Bench &bench) : bench(bench) {}
  ~RollbackRun();

  Bench &bench;
  std::unique_ptr<RecoveryWatch> watch;
  DesignState state;
  std::map<uint32_t, int> axi_issued;

  // core requests at the register block by offset, once watch_registers has found its port
  std::map<uint32_t, int> register_writes, register_reads;
  bool watch_registers();

  cw_tlm::Recovery &model() { return *bench.model().recovery(); }
  bool start(ProgramMode mode, const std::function<void()> &before_run = nullptr);

  // one bit of a general-purpose register, seen in the state signature of the next cycle
  bool flip_gpr(int core, int index, int bit);

  // a flip in the main core, then the model's alarm
  bool alarm();
  uint64_t alarm_cycle() { return model().rollbacks().back().alarm_cycle; }
  bool wait_first_retirement();

  // checks of the fault registers against the model
  void expect_recovered(const char *what);
  void expect_escalation(uint32_t wanted, const char *what);

  // every AXI request to the addresses given, and with the register requests the total against
  // the model's commits
  void expect_issued(const std::map<uint32_t, int> &wanted, const char *what);
};
