#include "safety_bench.h"

#include <unistd.h>

#include <algorithm>
#include <cstdarg>
#include <cstring>

#include "recovery_watch.h"

namespace {

int failures = 0;
uint64_t current_cycle = 0;
std::string first_failure;
std::vector<std::string> distinct;

// Verilator names a failed assertion only in the line it prints, so stdout is passed through a
// stream that keeps the hierarchical name from each such line.
int console = -1;
std::string pending_line;
std::vector<std::string> failed_assertions;

ssize_t pass_output(void *, const char *data, size_t size) {
  for (size_t done = 0; done < size;) {
    ssize_t written = write(console, data + done, size - done);
    if (written <= 0) break;
    done += size_t(written);
  }
  pending_line.append(data, size);
  static const std::string marker = "Assertion failed in ";
  for (size_t end = pending_line.find('\n'); end != std::string::npos; end = pending_line.find('\n')) {
    size_t at = pending_line.find(marker);
    if (at < end) {
      size_t name = at + marker.size();
      size_t stop = std::min(end, pending_line.find(':', name));
      failed_assertions.push_back(pending_line.substr(name, stop - name));
    }
    pending_line.erase(0, end + 1);
  }
  return ssize_t(size);
}

void capture_output() {
  if (console >= 0) return;
  fflush(stdout);
  console = dup(fileno(stdout));
  cookie_io_functions_t functions = {nullptr, pass_output, nullptr, nullptr};
  FILE *stream = console < 0 ? nullptr : fopencookie(nullptr, "w", functions);
  if (!stream) return;
  setvbuf(stream, nullptr, _IOLBF, 0);
  stdout = stream;
}

bool name_matches(const std::string &name, const std::string &end) {
  if (name.size() < end.size() || name.compare(name.size() - end.size(), end.size(), end) != 0) return false;
  return name.size() == end.size() || name[name.size() - end.size() - 1] == '.';
}

}  // namespace

// reporting used by the shared testbench components
void fail(const char *fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("FAIL [%lu] %s\n", current_cycle, text);
  std::string kind(text, strcspn(text, "0123456789"));
  bool seen = false;
  for (const std::string &earlier : distinct) seen |= earlier.compare(0, kind.size(), kind) == 0;
  if (!seen && distinct.size() < 3) {
    distinct.push_back(text);
    first_failure += (first_failure.empty() ? "" : " | ") + std::string(text);
  }
  failures++;
}

void note(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  printf("note [%lu] ", current_cycle);
  vprintf(fmt, args);
  putchar('\n');
  va_end(args);
}

int failure_count() { return failures; }
const std::string &first_failure_text() { return first_failure; }

uint64_t parse_number(const std::string &text) { return strtoull(text.c_str(), nullptr, 0); }

std::vector<TestCase> &test_registry() {
  static std::vector<TestCase> tests;
  return tests;
}

Bench::Bench(VerilatedContext *context, uint64_t seed)
    : context_(context), top_(new Vcw_dcls_top(context)), model_(cw_tlm::BuildConfig()) {
  capture_output();
  options_.seed = seed;
  options_.slow_latency = 400;
  axi_.reset(new AxiSlave(top_.get(), options_));
  apb_.reset(new ApbMaster(top_.get()));
  // both resets start high so that the first power-on reset is a real falling edge
  top_->clk = 0;
  top_->por_n = 1;
  top_->rst_n = 1;
  top_->eval();
  probes_.discover("");
  if (probes_.outputs[0].empty() || probes_.outputs[0].size() != probes_.outputs[1].size())
    fail("vpi: core outputs not found (%zu main, %zu checker)", probes_.outputs[0].size(), probes_.outputs[1].size());

  // the model follows the design in treating an alarm as fatal until the recovery units are present
  DesignState state;
  state.collect();
  cw_tlm::BuildConfig build;
  build.recovery_built = plusarg_number("recovery", recovery_units_present(state) ? 1 : 0) != 0;
  build.triple = probes_.has_third();
  model_.configure(build);
}

Bench::~Bench() { top_->final(); }

const Probe *Bench::core_signal(int core, const char *leaf) {
  const Probe *probe = probes_.find(core, leaf);
  if (!probe) fail("vpi: %s not found on core %d", leaf, core);
  return probe;
}

// domain timing from the two reset inputs
void Bench::por_assert() {
  por_low_ = true;
  top_->por_n = 0;
  top_->eval();
  power_on_reset_ = functional_reset_ = true;
  model_.power_on_reset();
  model_.functional_reset(true);
}

void Bench::por_release() {
  por_low_ = false;
  top_->por_n = 1;
  por_rise_ = cycle_;
}

void Bench::rst_assert() {
  rst_low_ = true;
  top_->rst_n = 0;
  rst_fall_ = cycle_;
}

void Bench::rst_release() {
  rst_low_ = false;
  top_->rst_n = 1;
  rst_rise_ = cycle_;
}

void Bench::set_flipped(const std::vector<std::string> &broken, const char *reason) {
  count_assertions();
  std::string names;
  for (const std::string &name : broken) {
    if (std::find(broken_.begin(), broken_.end(), name) == broken_.end()) broken_.push_back(name);
    if (std::find(announced_.begin(), announced_.end(), name) != announced_.end()) continue;
    announced_.push_back(name);
    names += " " + name;
  }

  // named once per test, although a campaign flips again after every power-on
  if (!names.empty()) note("the flip is expected to break%s: %s", names.c_str(), reason ? reason : "");
}

// failures since the last call, sorted into the flip's expected ones and the rest
void Bench::count_assertions() {
  uint64_t errors = context_->errorCount();
  if (errors == errors_seen_) return;
  fflush(stdout);
  uint64_t named = 0;
  for (const std::string &name : failed_assertions) {
    bool expected = false;
    for (const std::string &end : broken_) expected |= name_matches(name, end);
    (expected ? expected_ : unexpected_)[name]++;
    if (!expected) assertion_failures_++;
    named++;
  }
  failed_assertions.clear();

  // an error without a named assertion line counts as well
  if (errors - errors_seen_ > named) {
    unexpected_["(unnamed error)"] += errors - errors_seen_ - named;
    assertion_failures_ += errors - errors_seen_ - named;
  }
  errors_seen_ = errors;
}

void Bench::report_assertions() const {
  for (const auto &item : expected_)
    note("expected after the flip: %s, %lu failures", item.first.c_str(), item.second);
  for (const std::string &end : announced_) {
    bool seen = false;
    for (const auto &item : expected_) seen |= name_matches(item.first, end);
    if (!seen) note("expected after the flip: %s never failed", end.c_str());
  }
}

void Bench::power_on(int low_cycles) {
  count_assertions();
  broken_.clear();
  safe_state_seen_ = false;
  err_edges_.clear();
  valid_rises_.clear();
  irq_ext = 0;
  debug_req = 0;
  // from random initial state a flop whose reset net already reads low sees no falling edge, so
  // it is only cleared at the first clock edge: assertions stay off for the first edges
  bool first = (cycle_ == 0);
  if (first) context_->assertOn(false);
  por_assert();
  rst_release();
  for (int i = 0; i < low_cycles; i++) {
    if (first && i == 4) context_->assertOn(true);
    tick();
  }
  if (first) context_->assertOn(true);
  por_release();
  while (functional_reset_) tick();
}

void Bench::tick() {
  Vcw_dcls_top *t = top_.get();
  if (cycle_ >= cycle_limit_) throw std::runtime_error("cycle watchdog expired");

  // rst_n starts the quiesce cycle three edges after it falls, asserts the functional reset four
  // edges after it falls and releases it three edges after it rises
  bool rst_high_3 = (rst_history_ >> 2) & 1, rst_low_4 = !((rst_history_ >> 3) & 1);
  if (por_low_) {
    power_on_reset_ = functional_reset_ = true;
  } else if (power_on_reset_ && cycle_ >= por_rise_ + 2) {
    power_on_reset_ = false;
  }
  if (!power_on_reset_ && !por_low_) {
    bool held = functional_reset_;
    if (rst_high_3)
      held = false;
    else if (rst_low_4)
      held = true;
    if (cycle_ < por_rise_ + 3) held = true;
    if (held && !functional_reset_) {
      functional_reset_ = true;
      model_.functional_reset(true);
    } else if (!held && functional_reset_) {
      functional_reset_ = false;
      functional_release_ = cycle_;
      model_.functional_reset(false);
    }
    if (!rst_high_3 && !functional_reset_) model_.quiesce();
  }
  if (functional_reset_) {
    model_.set_init_done(model_.value(cw_tlm::kStatus) & 1);
  } else {
    uint64_t since = cycle_ - functional_release_;
    // the boot round is 42 steps in triple-core mode
    if (since == (model_.triple() ? 170u : 58u)) model_.set_selftest_busy(false);
    if (since == 2049) model_.set_init_done(true);
  }
  if (power_on_reset_) model_.set_selftest_busy(true);

  t->clk = 0;
  apb_->drive();
  axi_->drive();
  t->irq_ext = irq_ext;
  t->irq_timer = 0;
  t->irq_soft = 0;
  t->debug_req = debug_req;
  t->mtime = cycle_ / 4;
  t->eval();

  current_cycle = cycle_;
  mirror_apb();
  apb_->sample();
  axi_in_reset_ = power_on_reset_ || functional_reset_;
  axi_->sample(cycle_, axi_in_reset_, axi_in_reset_);
  sample_outputs();
  for (auto &monitor : monitors) monitor();

  t->clk = 1;
  t->eval();
  context_->timeInc(1);

  count_assertions();
  if (power_on_reset_) model_.power_on_reset();
  model_.tick();
  rst_history_ = (rst_history_ << 1) | (t->rst_n & 1);
  cycle_++;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;
  fail("timeout after %lu cycles waiting for %s", limit, what);
  return false;
}

// every apb setup cycle is also played on the model
void Bench::mirror_apb() {
  Vcw_dcls_top *t = top_.get();
  if (!t->apb_psel || t->apb_penable) return;
  uint32_t addr = t->apb_paddr;
  Result predicted;
  predicted.setup = cycle_;
  if (power_on_reset_) {
    predicted.expected_error = true;
  } else if (addr >= kApbRegs && addr < kApbRegs + 0x1000) {
    uint32_t offset = addr - kApbRegs;
    if (t->apb_pwrite)
      predicted.expected_error = !model_.apb_write(offset, t->apb_pwdata, t->apb_pstrb);
    else
      predicted.expected_error = !model_.apb_read(offset, predicted.expected_data);
  } else if (addr >= kApbRegs) {
    predicted.expected_error = true;
  } else {
    bool window_ok = !functional_reset_ && (model_.value(cw_tlm::kStatus) & 1);
    if (t->apb_pwrite && model_.run()) window_ok = false;
    predicted.expected_error = !window_ok;
    if (window_ok && t->apb_pwrite) model_.window_write();
  }
  predictions_.push_back(predicted);
}

std::vector<Bench::Result> Bench::burst(const std::vector<Request> &requests, uint64_t setup) {
  std::vector<Result> results(requests.size());
  while (!apb_->idle()) tick();
  if (setup) {
    if (setup < cycle_ + 1) fail("apb: setup cycle %lu already passed at %lu", setup, cycle_);
    while (cycle_ + 1 < setup) tick();
  }

  // queued together, the transfers run back to back with setups two cycles apart
  std::vector<std::shared_ptr<ApbMaster::Op>> ops;
  for (const Request &request : requests)
    ops.push_back(apb_->post(request.write, request.addr, request.data, request.strobe));
  predictions_.clear();
  uint64_t start = cycle_;
  while (!ops.back()->done && cycle_ - start < 5000 + 4 * ops.size()) tick();
  for (size_t i = 0; i < ops.size(); i++) {
    if (!ops[i]->done) {
      fail("apb: %s of 0x%05x never completed", requests[i].write ? "write" : "read", requests[i].addr);
      continue;
    }
    if (i < predictions_.size()) results[i] = predictions_[i];
    results[i].data = ops[i]->rdata;
    results[i].error = ops[i]->slverr;
  }
  if (setup && results[0].setup != setup)
    fail("apb: access to 0x%05x set up in cycle %lu, wanted %lu", requests[0].addr, results[0].setup, setup);
  return results;
}

Bench::Result Bench::access(bool write, uint32_t addr, uint32_t data, uint8_t strobe, uint64_t setup) {
  return burst({{write, addr, data, strobe}}, setup)[0];
}

uint32_t Bench::read(uint32_t addr, bool *error) {
  Result result = access(false, addr);
  if (error) *error = result.error;
  return result.data;
}

bool Bench::write(uint32_t addr, uint32_t data, uint8_t strobe) { return !access(true, addr, data, strobe).error; }

bool Bench::check_read(uint32_t addr, const char *what, bool compare_data) {
  Result result = access(false, addr);
  bool ok = result.error == result.expected_error && (!compare_data || result.data == result.expected_data);
  if (!ok)
    fail("%s: read of 0x%05x in cycle %lu gave 0x%08x%s, expected 0x%08x%s", what, addr, result.setup, result.data,
         result.error ? " PSLVERR" : "", result.expected_data, result.expected_error ? " PSLVERR" : "");
  return ok;
}

bool Bench::check_write(uint32_t addr, uint32_t data, const char *what, uint8_t strobe) {
  Result result = access(true, addr, data, strobe);
  bool ok = result.error == result.expected_error;
  if (!ok)
    fail("%s: write of 0x%08x to 0x%05x strobe 0x%x in cycle %lu %s, expected %s", what, data, addr, strobe,
         result.setup, result.error ? "answered PSLVERR" : "was accepted",
         result.expected_error ? "PSLVERR" : "acceptance");
  return ok;
}

bool Bench::wait_init() {
  uint64_t start = cycle_;
  while (!(read(reg(cw_tlm::kStatus)) & 1)) {
    if (cycle_ - start > 6000) {
      fail("boot: STATUS.INIT_DONE not set after %lu cycles", cycle_ - start);
      return false;
    }
  }
  return true;
}

bool Bench::load(const ElfImage &image) {
  for (const auto &segment : image.segments) {
    uint64_t base = segment.first;
    const std::vector<uint8_t> &bytes = segment.second;
    bool itcm = base >= kItcmBase && base + bytes.size() <= kItcmBase + kTcmBytes;
    uint32_t window = itcm ? uint32_t(base - kItcmBase) : kApbDtcm + uint32_t(base - kDtcmBase);
    for (uint64_t offset = 0; offset < bytes.size();) {
      uint32_t addr = (window + uint32_t(offset)) & ~3u;
      uint32_t word = 0;
      uint8_t strobe = 0;
      for (uint32_t i = (window + uint32_t(offset)) & 3u; i < 4 && offset < bytes.size(); i++, offset++) {
        word |= uint32_t(bytes[offset]) << (8 * i);
        strobe |= 1 << i;
      }
      if (!write(addr, word, strobe)) {
        fail("boot: window write to 0x%05x answered PSLVERR", addr);
        return false;
      }
    }
  }
  return true;
}

bool Bench::set_word(const ElfImage &image, const std::string &name, uint32_t value) {
  auto it = image.symbols.find(name);
  if (it == image.symbols.end()) {
    fail("program: symbol %s missing", name.c_str());
    return false;
  }
  uint32_t addr = kApbDtcm + uint32_t(it->second - kDtcmBase);
  return write(addr, value);
}

bool Bench::start(uint32_t ctrl) {
  Result result = access(true, reg(cw_tlm::kCtrl), ctrl);
  if (result.error) {
    fail("boot: CTRL.RUN write answered PSLVERR");
    return false;
  }
  run_cycle_ = result.setup + 1;
  return true;
}

void Bench::clear_divergence() {
  diverged_ = false;
  divergence_signal_.clear();
  main_history_.clear();
}

uint64_t Bench::axi_valid_rises_after(uint64_t cycle) const {
  uint64_t count = 0;
  for (uint64_t rise : valid_rises_)
    if (rise > cycle) count++;
  return count;
}

void Bench::sample_outputs() {
  Vcw_dcls_top *t = top_.get();
  // outputs are random until the power-on reset has reached every flop
  if (t->safe_state && !safe_state_seen_ && !power_on_reset_) {
    safe_state_seen_ = true;
    safe_state_cycle_ = cycle_;
  }
  if (int(t->err_pin) != last_err_pin_) err_edges_.push_back(cycle_);
  last_err_pin_ = t->err_pin;
  if ((t->axi_arvalid && !last_arvalid_) || (t->axi_awvalid && !last_awvalid_)) valid_rises_.push_back(cycle_);
  last_arvalid_ = t->axi_arvalid;
  last_awvalid_ = t->axi_awvalid;

  if (!tracking_ || diverged_ || functional_reset_) {
    main_history_.clear();
    return;
  }
  std::vector<uint32_t> main, checker;
  for (const Probe &probe : probes_.outputs[0]) probes_.read_words(probe, main);
  for (const Probe &probe : probes_.outputs[1]) probes_.read_words(probe, checker);
  main_history_.push_back(main);
  if (main_history_.size() > 3) main_history_.pop_front();
  if (main_history_.size() < 3 || main_history_.front() == checker) return;

  diverged_ = true;
  divergence_cycle_ = cycle_ - 2;
  const std::vector<uint32_t> &old = main_history_.front();
  size_t word = 0;
  for (const Probe &probe : probes_.outputs[0]) {
    size_t words = (probe.width + 31) / 32;
    for (size_t i = 0; i < words && divergence_signal_.empty(); i++)
      if (old[word + i] != checker[word + i]) divergence_signal_ = probe.name;
    word += words;
  }
}

bool boot_program(Bench &bench, ProgramMode mode, const std::function<void()> &before_run) {
  if (!bench.wait_init()) return false;
  if (!bench.load(program())) return false;
  if (!bench.set_word(program(), "mode", mode)) return false;
  if (before_run) before_run();
  return bench.start();
}
