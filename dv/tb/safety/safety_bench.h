#pragma once

#include <functional>
#include <deque>
#include <map>
#include <stdexcept>
#include <memory>
#include <string>
#include <vector>

#include "cw_tlm.h"
#include "tb.h"

// register offsets in the APB view
inline uint32_t reg(uint32_t offset) { return kApbRegs + offset; }

constexpr int kSafeLatency = 5;  // divergent main output at t, safe_state at t+5 without the rollback path

class Bench {
 public:
  Bench(VerilatedContext *context, uint64_t seed);
  ~Bench();

  Vcw_dcls_top *top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  cw_tlm::Island &model() { return model_; }
  AxiSlave &axi() { return *axi_; }
  CoreProbes &probes() { return probes_; }
  Options &options() { return options_; }
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // one clock cycle, with the monitors before the rising edge
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const char *what);
  std::vector<std::function<void()>> monitors;
  uint8_t irq_ext = 0;
  uint8_t debug_req = 0;

  // From a test's own flip until the next power-on, failures of the assertions it names are only
  // reported. A name matches the end of the hierarchical name (u_recovery_formal_chk.a_horizon).
  // Every other assertion failure fails the test.
  void set_flipped(const std::vector<std::string> &broken = {}, const char *reason = nullptr);
  uint64_t assertion_failures() const { return assertion_failures_; }
  const std::map<std::string, uint64_t> &unexpected_assertions() const { return unexpected_; }
  void report_assertions() const;

  // resets, with the model following the specified domain timing
  void power_on(int low_cycles = 8);
  void por_assert();
  void por_release();
  void rst_assert();
  void rst_release();
  bool functional_in_reset() const { return functional_reset_; }
  uint64_t functional_release_cycle() const { return functional_release_; }

  // blocking apb accesses, each answer predicted by the model
  struct Result {
    uint32_t data = 0;
    bool error = false;
    uint32_t expected_data = 0;
    bool expected_error = false;
    uint64_t setup = 0;
  };
  struct Request {
    bool write;
    uint32_t addr;
    uint32_t data;
    uint8_t strobe;
  };
  std::vector<Result> burst(const std::vector<Request> &requests, uint64_t setup = 0);
  Result access(bool write, uint32_t addr, uint32_t data = 0, uint8_t strobe = 0xF, uint64_t setup = 0);
  uint32_t read(uint32_t addr, bool *error = nullptr);
  bool write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF);
  bool check_read(uint32_t addr, const char *what, bool compare_data = true);
  bool check_write(uint32_t addr, uint32_t data, const char *what, uint8_t strobe = 0xF);

  // boot flow
  bool wait_init();
  bool load(const ElfImage &image);
  bool set_word(const ElfImage &image, const std::string &symbol, uint32_t value);
  bool start(uint32_t ctrl = 1);
  uint64_t run_cycle() const { return run_cycle_; }

  // main core against checker, main output of cycle t against checker output of cycle t+2
  void track_divergence(bool on) { tracking_ = on; }
  bool diverged() const { return diverged_; }
  uint64_t divergence_cycle() const { return divergence_cycle_; }
  const std::string &divergence_signal() const { return divergence_signal_; }
  void clear_divergence();

  // safety outputs
  uint64_t safe_state_cycle() const { return safe_state_cycle_; }
  bool safe_state_seen() const { return safe_state_seen_; }
  const std::vector<uint64_t> &err_pin_edges() const { return err_edges_; }
  uint64_t axi_valid_rises_after(uint64_t cycle) const;

  // core probes found by name on the main core (index 0) or the checker (1)
  const Probe *core_signal(int core, const char *leaf);
  uint64_t value(const Probe *probe) { return probe ? probes_.read(*probe) : 0; }

 private:
  void sample_outputs();
  void mirror_apb();

  VerilatedContext *context_;
  Options options_;
  std::unique_ptr<Vcw_dcls_top> top_;
  std::unique_ptr<AxiSlave> axi_;
  std::unique_ptr<ApbMaster> apb_;
  CoreProbes probes_;
  cw_tlm::Island model_;

  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = ~0ull;
  void count_assertions();
  uint64_t errors_seen_ = 0, assertion_failures_ = 0;
  std::vector<std::string> broken_, announced_;
  std::map<std::string, uint64_t> unexpected_, expected_;
  bool por_low_ = false, rst_low_ = false;
  uint64_t por_rise_ = 0, rst_fall_ = 0, rst_rise_ = 0;
  uint64_t rst_history_ = ~0ull;
  bool functional_reset_ = true, power_on_reset_ = true;
  uint64_t functional_release_ = 0;
  uint64_t run_cycle_ = 0;
  bool axi_in_reset_ = true;

  std::deque<Result> predictions_;

  bool tracking_ = false;
  bool diverged_ = false;
  uint64_t divergence_cycle_ = 0;
  std::string divergence_signal_;
  std::deque<std::vector<uint32_t>> main_history_;

  bool safe_state_seen_ = false;
  uint64_t safe_state_cycle_ = 0;
  int last_err_pin_ = 0;
  std::vector<uint64_t> err_edges_;
  std::vector<uint64_t> valid_rises_;
  bool last_arvalid_ = false, last_awvalid_ = false;
};

// test registry
struct TestCase {
  const char *name;
  std::function<void(Bench &)> body;
  uint64_t cycle_limit;
};
std::vector<TestCase> &test_registry();
struct Register {
  Register(const char *name, std::function<void(Bench &)> body, uint64_t limit = 400000) {
    test_registry().push_back({name, body, limit});
  }
};

// program shared by the tests, built by run.sh
const ElfImage &program();
std::string program_path();
uint32_t symbol(const char *name);
uint64_t plusarg_number(const char *name, uint64_t fallback);

// mode word of the program, patched through the window before RUN
enum ProgramMode : uint32_t {
  kModeTraffic = 0,
  kModeRegister = 1,
  kModeSlowLoads = 2,
  kModeLoadWord = 3,
  kModeIdle = 4,
  kModeRecover = 5,
  kModeWfiWait = 6,
  kModeSlowRuns = 7,
  kModeOpenLoad = 8,
  kModeInputReads = 9,
};

bool boot_program(Bench &bench, ProgramMode mode, const std::function<void()> &before_run = nullptr);
