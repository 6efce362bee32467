#include <cstdarg>
#include <cstring>
#include <limits>
#include <sstream>

#include "tb.h"
#include "verilated_cov.h"
#include "verilated_vpi.h"

namespace {

constexpr VerilatedAssertDirectiveType_t kChecks =
    VerilatedAssertDirectiveType_t(VerilatedAssertDirectiveType::DIRECTIVE_TYPE_ASSERT) |
    VerilatedAssertDirectiveType_t(VerilatedAssertDirectiveType::DIRECTIVE_TYPE_ASSUME);

int failures = 0;
uint64_t current_cycle = 0;

bool plusarg(int argc, char **argv, const char *name, std::string &value) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+' || strncmp(argv[i] + 1, name, length) != 0) continue;
    if (argv[i][1 + length] == '=') {
      value = argv[i] + 2 + length;
      return true;
    }
    if (argv[i][1 + length] == 0) {
      value = "1";
      return true;
    }
  }
  return false;
}

}  // namespace

void fail(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  fprintf(stdout, "FAIL [%lu] ", current_cycle);
  vfprintf(stdout, fmt, args);
  fputc('\n', stdout);
  va_end(args);
  failures++;
}

void note(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  fprintf(stdout, "note [%lu] ", current_cycle);
  vfprintf(stdout, fmt, args);
  fputc('\n', stdout);
  va_end(args);
}

int failure_count() { return failures; }

uint64_t parse_number(const std::string &text) { return strtoull(text.c_str(), nullptr, 0); }

void Windows::parse(const std::string &text) {
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    if (item.empty()) continue;
    size_t plus = item.find('+');
    uint64_t width = plus == std::string::npos ? 1 : parse_number(item.substr(plus + 1));
    item = item.substr(0, plus);
    size_t slash = item.find('/');
    uint64_t step = slash == std::string::npos ? 1 : parse_number(item.substr(slash + 1));
    item = item.substr(0, slash);
    size_t dash = item.find('-');
    uint64_t first = parse_number(item.substr(0, dash));
    uint64_t last = dash == std::string::npos ? first : parse_number(item.substr(dash + 1));
    spans.push_back({first, last, step ? step : 1, width});
  }
}

bool Windows::contains(uint64_t cycle) const {
  for (const Span &span : spans)
    if (cycle >= span.first && cycle <= span.last && (cycle - span.first) % span.step < span.width) return true;
  return false;
}

Testbench::Testbench(const Options &options, VerilatedContext *context)
    : options_(options), context_(context), top_(new Vcw_dcls_top(context)) {
  axi_.reset(new AxiSlave(top_.get(), options));
  apb_.reset(new ApbMaster(top_.get()));
  apb_->strict = options.apb_strict;
  irq_ext_.parse(options.irq_ext);
  irq_soft_.parse(options.irq_soft);
  debug_req_.parse(options.debug_req);
  axi_->on_request = [this](bool write, uint32_t addr, int size, uint64_t prot, uint64_t cycle) {
    check_gate(write, addr, size, prot, cycle);
    std::string kind = write ? "aw" : "ar";
    trigger(kind, ++trigger_counts_[kind]);
  };

  // core:signal:bit:when, several separated by commas. When is a cycle count from the run bit, or
  // an event with an optional .occurrence and +delay in cycles: ar and aw (an AXI request), dev (a
  // device request of the main core), req (a checkpoint request), tap, resume, since (the count of
  // instructions retired since the last validation) and @symbol (the retirement of that address)
  std::stringstream specs(options.inject);
  for (std::string spec; std::getline(specs, spec, ',');) {
    std::vector<std::string> fields;
    std::stringstream parts(spec);
    for (std::string field; std::getline(parts, field, ':');) fields.push_back(field);
    if (fields.size() != 4) {
      fail("inject: cannot parse %s", spec.c_str());
      continue;
    }
    Injection injection;
    injection.core = fields[0];
    injection.signal = fields[1];
    injection.bit = fields[2];
    std::string when = fields[3];
    if (!when.empty() && isdigit(when[0])) {
      injection.cycle = parse_number(when);
    } else {
      size_t plus = when.find('+');
      if (plus != std::string::npos) injection.delay = parse_number(when.substr(plus + 1));
      when = when.substr(0, plus);
      size_t dot = when.find('.');
      if (dot != std::string::npos) injection.count = parse_number(when.substr(dot + 1));
      injection.trigger = when.substr(0, dot);
    }
    injections_.push_back(injection);
  }

  // line:event[.occurrence][+delay]:width, lines ext, soft, timer and debug
  std::stringstream pulses(options.pulse);
  for (std::string spec; std::getline(pulses, spec, ',');) {
    std::vector<std::string> fields;
    std::stringstream parts(spec);
    for (std::string field; std::getline(parts, field, ':');) fields.push_back(field);
    if (fields.size() != 3) {
      fail("pulse: cannot parse %s", spec.c_str());
      continue;
    }
    Pulse pulse;
    pulse.line = fields[0];
    pulse.width = parse_number(fields[2]);
    std::string when = fields[1];
    size_t plus = when.find('+');
    if (plus != std::string::npos) pulse.delay = parse_number(when.substr(plus + 1));
    when = when.substr(0, plus);
    size_t dot = when.find('.');
    if (dot != std::string::npos) pulse.count = parse_number(when.substr(dot + 1));
    pulse.trigger = when.substr(0, dot);
    pulses_.push_back(pulse);
  }
}

bool Testbench::pulse_high(const std::string &line) const {
  for (const Pulse &pulse : pulses_)
    if (pulse.line == line && pulse.armed && cycle_ >= pulse.start && cycle_ < pulse.start + pulse.width) return true;
  return false;
}

Testbench::~Testbench() { top_->final(); }

void Testbench::tick() {
  Vcw_dcls_top *t = top_.get();
  t->clk = 0;

  // inputs for this cycle
  apb_->drive();
  axi_->drive();
  uint64_t since_run = running_ ? cycle_ - run_cycle_ : ~0ull;
  bool live = running_ && !in_reset_;
  t->irq_ext = live && (irq_ext_.contains(since_run) || axi_->line(kExtLineAddr) || pulse_high("ext")) ? 1 : 0;
  t->irq_soft = live && (irq_soft_.contains(since_run) || axi_->line(kSoftLineAddr) || pulse_high("soft")) ? 1 : 0;
  t->debug_req =
      live && (debug_req_.contains(since_run) || axi_->line(kDebugLineAddr) || pulse_high("debug")) ? 1 : 0;
  if (live && dev_valid_last_[0] && (t->irq_ext || t->irq_soft || t->debug_req || t->irq_timer)) device_wait_events_++;
  t->irq_timer = live && (mtime_ >= axi_->mtimecmp() || pulse_high("timer")) ? 1 : 0;
  t->mtime = mtime_;
  if (running_ && !injections_.empty()) inject_fault();
  t->eval();

  // monitors see the values that the rising edge will capture
  current_cycle = cycle_;
  apb_->sample();
  // the first edges of a reset may still see state from before it, random state after power-up
  axi_->sample(cycle_, in_reset_, in_reset_ && cycle_ >= reset_fall_cycle_ + 4);
  if (!in_reset_) {
    sample_cores();
    sample_safety();
  }

  t->clk = 1;
  t->eval();
  context_->timeInc(1);
  cycle_++;
  if (cycle_ % options_.mtime_div == 0) mtime_ += options_.mtime_step;
}

// assertions stay off for the first edges of the power-on reset, because random initial state
// reaches the first sampled edge before the asynchronous clear has been seen by every flop
void Testbench::reset() {
  top_->por_n = 0;
  top_->rst_n = 0;
  in_reset_ = true;
  reset_fall_cycle_ = cycle_;
  context_->assertOn(false);
  for (int i = 0; i < 16; i++) {
    if (i == 4) context_->assertOn(true);
    tick();
  }
  top_->por_n = 1;
  top_->rst_n = 1;
  in_reset_ = false;
  tick();
}

uint32_t Testbench::apb_read(uint32_t addr, bool *slverr) {
  auto op = apb_->post(false, addr, 0, 0);
  uint64_t start = cycle_;
  while (!op->done && cycle_ - start < 200000) tick();
  if (!op->done) fail("apb: read of 0x%05x never completed", addr);
  if (slverr) *slverr = op->slverr;
  return op->rdata;
}

bool Testbench::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto op = apb_->post(true, addr, data, strb);
  uint64_t start = cycle_;
  while (!op->done && cycle_ - start < 200000) tick();
  if (!op->done) fail("apb: write of 0x%05x never completed", addr);
  return op->done && !op->slverr;
}

// a reset in mid-run, with the accesses that the reset rules of each port allow
void Testbench::reset_pulse(bool power_on, uint64_t length) {
  note("reset: %s reset for %lu cycles", power_on ? "power-on" : "functional", length);
  if (power_on)
    top_->por_n = 0;
  else
    top_->rst_n = 0;
  in_reset_ = true;
  reset_fall_cycle_ = cycle_;
  running_ = false;
  for (int i = 0; i < 4; i++) tick();

  // power-on registers answer during a functional reset, functional ones and the window do not
  if (!power_on) {
    bool slverr = false;
    apb_read(kApbRegs + kRegFaultStatus, &slverr);
    if (slverr) fail("reset: FAULT_STATUS read answered PSLVERR during the functional reset");
    uint32_t id = apb_read(kApbRegs + kRegId, &slverr);
    if (slverr || id != 0x43570100u) fail("reset: ID read 0x%08x slverr %d during the functional reset", id, slverr);
    apb_read(kApbRegs + kRegCtrl, &slverr);
    if (!slverr) fail("reset: CTRL read completed without PSLVERR during the functional reset");
    apb_read(kApbDtcm, &slverr);
    if (!slverr) fail("reset: window read completed without PSLVERR during the functional reset");
  }
  while (cycle_ < reset_fall_cycle_ + length) tick();

  // the functional domain leaves reset on the third edge after the release
  top_->rst_n = 1;
  top_->por_n = 1;
  for (int i = 0; i < 3; i++) tick();
  in_reset_ = false;

  // the access log and the retire stream start again with the new run
  axi_->clear_log();
  expected_write_data_.clear();
  trace_.clear();
  for (uint64_t &value : gpr_) value = 0;
  journal_.clear();
  dmem_writes_.clear();
  pending_taps_.clear();
  validated_.clear();
  replay_expect_.clear();
  status_reads_.clear();
  newest_ = Checkpoint{0, {}, false};
  retired_since_validation_ = 0;
  diverged_ = false;

  // a rollback cut short by the reset never resumes, and RB_INTERRUPTED reports it
  if (!rollbacks_.empty() && !rollbacks_.back().done) rollbacks_.pop_back();
  presented_[0].clear();
  presented_[1].clear();
  dev_valid_last_[0] = dev_valid_last_[1] = false;
  main_history_.clear();
  checker_history_.clear();
  for (std::deque<RetireEvent> &events : recent_) events.clear();
  third_stopped_ = false;
  main_compare_stop_ = 0;
  // a power-on reset returns the island to lockstep mode until the boot enters triple-core mode again
  if (power_on) triple_ = false;
  last_err_pin_ = -1;
  err_toggles_ = 0;
  if (!power_on) {
    bool slverr = false;
    uint32_t status = apb_read(kApbRegs + kRegStatus, &slverr);
    if (slverr || (status & 2) || !(status & 1))
      fail("reset: first STATUS read after the functional reset is 0x%08x slverr %d", status, slverr);
  }
}

bool Testbench::boot() {
  bool slverr = false;
  uint32_t id = apb_read(kApbRegs + kRegId, &slverr);
  if (slverr || id != 0x43570100u) fail("boot: ID reads 0x%08x (slverr %d), expected 0x43570100", id, slverr);
  uint32_t build = apb_read(kApbRegs + kRegBuild);
  rollback_build_ = (build >> kBuildRollback) & 1;
  triple_build_ = (build >> kBuildTriple) & 1;

  uint64_t start = cycle_;
  while (!((apb_read(kApbRegs + kRegStatus) >> kStatusInitDone) & 1)) {
    if (cycle_ - start > 20000) {
      fail("boot: STATUS.INIT_DONE not set after %lu cycles", cycle_ - start);
      return false;
    }
  }
  note("boot: TCM init done after %lu cycles, BUILD 0x%x", cycle_ - start, build);

  if (!injections_.empty()) calibrate_dtcm();

  // MODE.TRIPLE takes effect at the release of the next functional reset, so it is written first and
  // followed by one, unless an earlier reset has already put the mode in effect. A test can then lock
  // the registers and try MODE itself.
  // the third core is compared only once the mode is in effect, because it is held in reset until then
  triple_ = false;
  if (options_.triple) {
    if (!((build >> kBuildTriple) & 1)) fail("boot: triple-core mode requested, but BUILD 0x%x lacks TRIPLE", build);
    if (!probes_.has_third()) fail("boot: triple-core mode requested, but the design has no third core");
    if (!((apb_read(kApbRegs + kRegStatus) >> kStatusTriple) & 1)) {
      if (!apb_write(kApbRegs + kRegMode, kModeTriple)) fail("boot: MODE.TRIPLE write answered PSLVERR");
      uint32_t mode = apb_read(kApbRegs + kRegMode);
      if (mode != kModeTriple) fail("boot: MODE reads 0x%x after the MODE.TRIPLE write", mode);
      top_->rst_n = 0;
      in_reset_ = true;
      reset_fall_cycle_ = cycle_;
      for (int i = 0; i < 6; i++) tick();
      top_->rst_n = 1;
      for (int i = 0; i < 3; i++) tick();
      in_reset_ = false;

      // outputs from before the reset are no reference for the cores that leave it
      main_history_.clear();
      checker_history_.clear();
      third_stopped_ = false;
      uint32_t status = apb_read(kApbRegs + kRegStatus);
      if (!((status >> kStatusTriple) & 1))
        fail("boot: STATUS 0x%08x lacks TRIPLE after the functional reset that follows MODE.TRIPLE", status);
    }
    triple_ = true;
  }

  // register writes of the test, offset:value pairs, ahead of the load so that ECC_INJECT
  // applies to the first window write
  std::stringstream writes(options_.apb_setup);
  for (std::string pair; std::getline(writes, pair, ',');) {
    size_t colon = pair.find(':');
    if (colon == std::string::npos) {
      fail("apb: cannot parse %s", pair.c_str());
      continue;
    }
    uint32_t offset = uint32_t(parse_number(pair.substr(0, colon)));
    std::string text = pair.substr(colon + 1);
    uint32_t data = uint32_t(parse_number(text));
    if (text[0] == '@') {
      if (!elf_.symbols.count(text.substr(1))) fail("apb: no symbol %s in the program", text.c_str());
      data = uint32_t(elf_.symbols[text.substr(1)]);
    }
    if (offset == 0x044) const_cast<Options &>(options_).errpin_period = data ? data : 1;
    if (offset == kRegDebugAddr) debug_addr_ = data & ~1u;
    if (offset == kRegEccInject && (data & 2)) double_error_words_ = 1;
    if (!apb_write(kApbRegs + offset, data))
      fail("apb: write to register 0x%03x answered PSLVERR", offset);
  }

  // host load through the window, whole words with strobes on the ragged edges. The bss is written
  // as zeros like any other segment, because a functional reset leaves the last run's TCM contents.
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> image = elf_.segments;
  for (const auto &fill : elf_.zero_fill) image.push_back({fill.first, std::vector<uint8_t>(fill.second, 0)});
  for (const auto &segment : image) {
    uint64_t base = segment.first;
    const std::vector<uint8_t> &bytes = segment.second;
    bool itcm = base >= kItcmBase && base + bytes.size() <= kItcmBase + kTcmBytes;
    bool dtcm = base >= kDtcmBase && base + bytes.size() <= kDtcmBase + kTcmBytes;
    if (!itcm && !dtcm) {
      fail("boot: segment at 0x%lx is outside the TCMs", base);
      return false;
    }
    uint32_t window = itcm ? kApbItcm + uint32_t(base - kItcmBase) : kApbDtcm + uint32_t(base - kDtcmBase);
    for (uint64_t offset = 0; offset < bytes.size();) {
      uint32_t addr = (window + uint32_t(offset)) & ~3u;
      uint32_t lane = (window + uint32_t(offset)) & 3u;
      uint32_t word = 0;
      uint8_t strb = 0;
      for (uint32_t i = lane; i < 4 && offset < bytes.size(); i++, offset++) {
        word |= uint32_t(bytes[offset]) << (8 * i);
        strb |= 1 << i;
      }
      // the other half of a word stored with a double error is written over an uncorrectable word
      if (!apb_write(addr, word, strb)) {
        if (double_error_words_ && (addr & 4)) {
          double_error_words_--;
          note("boot: window write to 0x%05x answered PSLVERR over the injected double error", addr);
          continue;
        }
        fail("boot: window write to 0x%05x answered PSLVERR", addr);
        return false;
      }
    }
    uint32_t last = (window + uint32_t(bytes.size()) - 1) & ~3u;
    uint32_t expect = 0;
    for (uint32_t i = 0; i < 4; i++) {
      uint64_t index = last - window + i;
      if (index < bytes.size()) expect |= uint32_t(bytes[index]) << (8 * i);
    }
    uint32_t seen = apb_read(last, &slverr);
    if (slverr || seen != expect)
      fail("boot: window readback at 0x%05x is 0x%08x, expected 0x%08x", last, seen, expect);
  }

  if (options_.ckpt_interval) apb_write(kApbRegs + kRegCkptInterval, options_.ckpt_interval);
  if (options_.bus_timeout) apb_write(kApbRegs + kRegBusTimeout, options_.bus_timeout);
  if (!apb_write(kApbRegs + kRegCtrl, 1)) fail("boot: CTRL.RUN write answered PSLVERR");
  running_ = true;
  run_cycle_ = cycle_;
  note("run: RUN set%s", triple_ ? " in triple-core mode" : "");
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  if (((status >> kStatusTriple) & 1) != (triple_ ? 1u : 0u))
    fail("boot: STATUS 0x%08x after RUN, TRIPLE expected %d", status, triple_);
  return true;
}

// one retire port event of a core, false in a cycle without one
bool Testbench::read_retire(int core, RetireEvent &event) {
  static const Probe *ret[kMaxCores][11];
  static const Probe *minstret[kMaxCores];
  static bool looked[kMaxCores] = {false, false, false};
  if (!looked[core]) {
    looked[core] = true;
    minstret[core] = probes_.find(core, "u_csr.minstret_q");
    const char *names[11][3] = {{"ret_valid", "", ""},         {"ret_pc", "", ""},
                                {"ret_insn", "", ""},          {"ret_rd", "ret_rd_idx", "ret_rd_addr"},
                                {"ret_rd_we", "", ""},         {"ret_rd_data", "ret_rd_value", ""},
                                {"ret_step", "", ""},          {"ret_trap_kind", "", ""},
                                {"ret_cause", "ret_trap_cause", ""}, {"ret_tval", "ret_trap_tval", ""},
                                {"ret_input_read", "", ""}};
    for (int i = 0; i < 11; i++) {
      ret[core][i] = nullptr;
      for (const char *name : names[i])
        if (*name && !ret[core][i]) ret[core][i] = probes_.find(core, name);
      if (!ret[core][i]) fail("vpi: retire port signal %s not found on the %s core", names[i][0], core_name(core));
    }
  }
  const Probe *const *port = ret[core];
  if (!port[0] || !probes_.read(*port[0])) return false;
  event = RetireEvent{};
  event.pc = port[1] ? probes_.read(*port[1]) : 0;
  event.insn = port[2] ? uint32_t(probes_.read(*port[2])) : 0;
  bool we = port[4] ? probes_.read(*port[4]) : false;
  event.rd = we && port[3] ? int(probes_.read(*port[3])) : 0;
  event.value = event.rd && port[5] ? probes_.read(*port[5]) : 0;
  event.step = port[6] ? probes_.read(*port[6]) : 0;
  event.trap_kind = port[7] ? int(probes_.read(*port[7])) : 0;
  event.cause = port[8] ? int(probes_.read(*port[8])) : 0;
  event.tval = port[9] ? probes_.read(*port[9]) : 0;
  event.input_read = port[10] ? probes_.read(*port[10]) : false;
  event.cycle = cycle_;
  event.minstret = minstret[core] ? probes_.read(*minstret[core]) : 0;
  return true;
}

void Testbench::sample_cores() {
  static bool looked = false;
  static const Probe *dev[2][7];
  if (!looked) {
    looked = true;
    const char *dev_names[7] = {"dev_req_valid", "dev_req_addr", "dev_req_write", "dev_req_size",
                                "dev_req_wdata", "dev_rsp_valid", "dev_req_priv"};
    for (int core = 0; core < 2; core++)
      for (int i = 0; i < 7; i++) {
        dev[core][i] = probes_.find(core, dev_names[i]);
        if (!dev[core][i] && i < 6) fail("vpi: %s not found on core %d", dev_names[i], core);
      }
  }

  // retire streams of the checker and the third core, for the donor of a forward recovery
  if (triple_)
    for (int core = kCoreChecker; core <= kCoreThird; core++) {
      RetireEvent other;
      if (!read_retire(core, other)) continue;
      recent_[core].push_back(other);
      if (recent_[core].size() > 64) recent_[core].pop_front();
    }

  // retire stream of the main core
  RetireEvent event;
  if (read_retire(kCoreMain, event)) {
    if (triple_) {
      recent_[kCoreMain].push_back(event);
      if (recent_[kCoreMain].size() > 64) recent_[kCoreMain].pop_front();
    }
    if (!end_retired_) {
      retire_event(event);

      // a step count that goes back without an alarm is a rollback the testbench did not predict
      if (!trace_.empty() && trace_.back().step >= event.step) {
        fail("retire: step count goes back from %lu to %lu without an alarm", trace_.back().step, event.step);
        while (!trace_.empty() && trace_.back().step >= event.step) trace_.pop_back();
      }
      if (!trace_.empty() && trace_.back().step + 1 != event.step)
        fail("retire: step count jumps from %lu to %lu", trace_.back().step, event.step);
      if (trace_.empty() && event.step != 0) fail("retire: first event has step %lu", event.step);
      trace_.push_back(event);
    }
    if ((!injections_.empty() || !pulses_.empty()) && event.trap_kind == 0) {
      char key[32];
      snprintf(key, sizeof key, "pc:0x%lx", event.pc);
      trigger(key, ++trigger_counts_[key]);
    }
    if (options_.verbose)
      note("retire step %lu pc 0x%lx insn 0x%08x rd x%d 0x%lx trap %d/%d", event.step, event.pc, event.insn, event.rd,
           event.value, event.trap_kind, event.cause);
    if ((event.trap_kind == 2 || event.trap_kind == 3) && dev_valid_last_[0])
      fail("retire: %s entry at step %lu while a device access is presented", event.trap_kind == 2 ? "interrupt" : "debug",
           event.step);
    if (event.pc == options_.end_pc && event.trap_kind == 0 && !end_retired_) {
      end_retired_ = true;
      end_retire_cycle_ = cycle_;
    }
  }

  // device requests of both cores, a request is new when valid rises or follows a response
  for (int core = 0; core < 2; core++) {
    if (!dev[core][0]) continue;
    bool valid = probes_.read(*dev[core][0]);
    bool response = dev[core][5] && probes_.read(*dev[core][5]);
    if (valid && !dev_valid_last_[core]) {
      DeviceRequest request{cycle_, dev[core][2] && probes_.read(*dev[core][2]) != 0, probes_.read(*dev[core][1]),
                            dev[core][3] ? probes_.read(*dev[core][3]) : 0,
                            dev[core][4] ? probes_.read(*dev[core][4]) : 0,
                            dev[core][6] ? probes_.read(*dev[core][6]) : 0};
      presented_[core].push_back(request);
      if (presented_[core].size() > 64) presented_[core].pop_front();
      if (core == 0) trigger("dev", ++trigger_counts_["dev"]);
      if (core == 1) {
        // the checker presents the same request exactly two cycles after the main core
        bool paired = false;
        for (const DeviceRequest &main : presented_[0])
          if (main.first_cycle + 2 == cycle_) {
            paired = true;
            if (main.addr != request.addr || main.write != request.write || main.size != request.size ||
                (main.write && main.wdata != request.wdata))
              fail("gate: checker request 0x%lx differs from main request 0x%lx", request.addr, main.addr);
          }
        if (!paired && !diverged_) fail("gate: checker request to 0x%lx has no main request 2 cycles before", request.addr);
      }
    }
    if (core == 0 && response && !presented_[0].empty()) {
      const DeviceRequest &main = presented_[0].back();
      if ((main.addr & ~0xFFFull) == kRegsBase && cycle_ < main.first_cycle + 5)
        fail("gate: register access to 0x%lx answered %lu cycles after it was presented", main.addr,
             cycle_ - main.first_cycle);
    }
    dev_valid_last_[core] = valid && !response;
  }
  track_checkpoints();
}

void Testbench::check_gate(bool write, uint32_t addr, int size, uint64_t prot, uint64_t cycle) {
  gate_checked_++;
  if (presented_[0].empty()) {
    fail("gate: AXI %s to 0x%08x left without any core request", write ? "write" : "read", addr);
    return;
  }
  const DeviceRequest &main = presented_[0].back();
  if (main.addr != addr || main.write != write || int(main.size) != size)
    fail("gate: AXI %s 0x%08x size %d does not match the main request %s 0x%lx size %lu", write ? "write" : "read",
         addr, size, main.write ? "write" : "read", main.addr, main.size);
  if ((prot & 1) != main.priv)
    fail("gate: AXI request to 0x%08x has prot %lu, the main core's privilege bit is %lu", addr, prot, main.priv);
  if (cycle < main.first_cycle + 6)
    fail("gate: AXI request to 0x%08x rose %lu cycles after the main core presented it, expected 6 or more", addr,
         cycle - main.first_cycle);
  bool checker = false;
  for (const DeviceRequest &other : presented_[1])
    if (other.first_cycle == main.first_cycle + 2 && other.addr == main.addr && other.write == main.write)
      checker = true;
  if (!checker) fail("gate: AXI request to 0x%08x was never presented by the checker core", addr);
  // a request of the resumed cores is compared again, although the stream is taken up only at their
  // first retirement, which after a forward recovery can be this device access
  bool resumed = !rollbacks_.empty() && rollbacks_.back().resume && main.first_cycle >= rollbacks_.back().resume &&
                 divergence_cycle_ < rollbacks_.back().resume;
  if (diverged_ && !resumed && cycle >= divergence_cycle_ && main.first_cycle >= divergence_cycle_)
    fail("gate: AXI request to 0x%08x presented after the cores diverged", addr);
  if (safe_state_seen_) fail("gate: AXI request to 0x%08x after safe_state", addr);
  if (write) {
    uint64_t mask = main.size >= 3 ? ~0ull : (1ull << (8 << main.size)) - 1;
    expected_write_data_.push_back(main.wdata & mask);
  }
}

void Testbench::sample_safety() {
  Vcw_dcls_top *t = top_.get();
  if (t->safe_state && !safe_state_seen_) {
    safe_state_seen_ = true;
    safe_state_cycle_ = cycle_;
    note("safety: safe_state asserted");
  }
  if (t->fault_irq && !fault_irq_seen_) {
    fault_irq_seen_ = true;
    fault_irq_cycle_ = cycle_;
    note("safety: fault_irq asserted");
  }
  if (last_err_pin_ >= 0 && int(t->err_pin) != last_err_pin_) {
    // a healthy island toggles the pin once every ERRPIN_PERIOD cycles
    if (!running_) fail("safety: err_pin changed level while CTRL.RUN is clear");
    if (err_toggles_ && !safe_state_seen_ && cycle_ - last_toggle_cycle_ != options_.errpin_period)
      fail("safety: err_pin changed level %lu cycles after the previous change, expected %u",
           cycle_ - last_toggle_cycle_, options_.errpin_period);
    if (!err_toggles_) first_toggle_cycle_ = cycle_;
    last_toggle_cycle_ = cycle_;
    err_toggles_++;
    if (safe_state_seen_ && cycle_ > safe_state_cycle_ + 4) err_toggles_after_safe_++;
  }
  last_err_pin_ = t->err_pin;

  bool alarm = probes_.alarm.handle && probes_.read(probes_.alarm);
  if (alarm && !alarm_high_) {
    alarm_cycles_.push_back(cycle_);
    if (!alarm_seen_) alarm_cycle_ = cycle_;
    alarm_seen_ = true;
    note("safety: alarm %s", probes_.alarm.name.c_str());
  }
  alarm_high_ = alarm;

  if (probes_.has_third() && probes_.third_alarm.handle) {
    bool third_alarm = probes_.read(probes_.third_alarm);
    if (third_alarm && !third_alarm_high_) {
      third_alarm_cycles_.push_back(cycle_);
      note("safety: third-core alarm %s", probes_.third_alarm.name.c_str());
      if (!triple_) fail("safety: third-core alarm outside triple-core mode");
    }
    third_alarm_high_ = third_alarm;
  }

  // own comparison: main outputs of cycle t against checker outputs of cycle t+2, and in triple-core
  // mode the third core's outputs of cycle t+4 against both
  std::vector<uint32_t> main, checker, third;
  for (const Probe &probe : probes_.outputs[0]) probes_.read_words(probe, main);
  for (const Probe &probe : probes_.outputs[1]) probes_.read_words(probe, checker);
  main_history_.push_back(main);
  if (main_history_.size() > 5) main_history_.pop_front();
  checker_history_.push_back(checker);
  if (checker_history_.size() > 3) checker_history_.pop_front();
  size_t depth = main_history_.size();
  if (main_compare_stop_ && cycle_ >= main_compare_stop_) {
    diverged_ = true;
    main_compare_stop_ = 0;
  }
  if (depth >= 3 && !diverged_ && main_history_[depth - 3] != checker) {
    diverged_ = true;
    divergence_cycle_ = cycle_ - 2;
    divergence_signal_.clear();
    size_t word = 0;
    const std::vector<uint32_t> &old = main_history_[depth - 3];
    for (const Probe &probe : probes_.outputs[0]) {
      size_t words = (probe.width + 31) / 32;
      for (size_t i = 0; i < words; i++)
        if (word + i < old.size() && word + i < checker.size() && old[word + i] != checker[word + i] &&
            divergence_signal_.empty())
          divergence_signal_ = probe.name;
      word += words;
    }
    note("compare: main output %s diverges at cycle %lu", divergence_signal_.c_str(), divergence_cycle_);
    episodes_.push_back({divergence_cycle_, divergence_signal_, 0});
  }
  if (!triple_) return;
  for (const Probe &probe : probes_.outputs[kCoreThird]) probes_.read_words(probe, third);
  if (depth == 5 && checker_history_.size() == 3) compare_third(main_history_[0], checker_history_[0], third);
}

// The third core drives the outputs of a program cycle four cycles after the main core and two after
// the checker. Where those two agree, a different third-core output raises the third-core alarm two
// cycles later. Where they differ, the third core's outputs are the vote of the main/checker alarm.
void Testbench::compare_third(const std::vector<uint32_t> &main, const std::vector<uint32_t> &checker,
                              const std::vector<uint32_t> &third) {
  for (Rollback &recovery : rollbacks_)
    if (!recovery.decided && !recovery.third_alarm && recovery.divergence + 4 == cycle_)
      decide_forward(recovery, main, checker, third);
  if (third_stopped_ || main != checker || third == main) return;
  third_stopped_ = true;
  std::string signal;
  size_t word = 0;
  for (const Probe &probe : probes_.outputs[kCoreThird]) {
    size_t words = (probe.width + 31) / 32;
    for (size_t i = 0; i < words && signal.empty(); i++)
      if (word + i < third.size() && third[word + i] != main[word + i]) signal = probe.name;
    word += words;
  }
  note("compare: third core output %s diverges at cycle %lu (main core cycle %lu)", signal.c_str(), cycle_,
       cycle_ - 4);
  third_episodes_.push_back({cycle_, signal});
}

// the vote over the lanes of the divergent cycle, for a main/checker alarm
void Testbench::decide_forward(Rollback &recovery, const std::vector<uint32_t> &main,
                               const std::vector<uint32_t> &checker, const std::vector<uint32_t> &third) {
  recovery.decided = true;
  bool lane_main[kLanes], lane_checker[kLanes];
  for (int lane = 0; lane < kLanes; lane++) lane_main[lane] = lane_checker[lane] = true;
  size_t word = 0;
  for (const Probe &probe : probes_.outputs[kCoreThird]) {
    size_t words = (probe.width + 31) / 32;
    int lane = output_lane(probe.name);
    for (size_t i = 0; i < words; i++) {
      size_t at = word + i;
      if (at >= third.size() || at >= main.size() || at >= checker.size()) continue;
      if (third[at] != main[at]) lane_main[lane] = false;
      if (third[at] != checker[at]) lane_checker[lane] = false;
    }
    word += words;
  }
  bool all_main = true, all_checker = true, covered = true;
  for (int lane = 0; lane < kLanes; lane++) {
    all_main &= lane_main[lane];
    all_checker &= lane_checker[lane];
    covered &= lane_main[lane] || lane_checker[lane];
  }
  bool both_alarms = false;
  for (uint64_t alarm : third_alarm_cycles_) both_alarms |= alarm == recovery.alarm;
  for (const ThirdEpisode &episode : third_episodes_) both_alarms |= episode.driven + 2 == recovery.alarm;
  if (both_alarms) {
    recovery.fallback = 2;
  } else if (all_main && !all_checker) {
    recovery.minority = kCoreChecker;
  } else if (all_checker && !all_main) {
    recovery.minority = kCoreMain;
  } else {
    recovery.fallback = covered && !all_main ? 3 : 1;
  }
  if (recovery.minority >= 0)
    note("vote: the third core agrees with the %s core, forward recovery expected", recovery.minority == kCoreMain ? "checker" : "main");
  else
    note("vote: no majority (fallback %d), rollback expected", recovery.fallback);
}

void Testbench::inject_fault() {
  for (size_t number = 0; number < injections_.size(); number++) {
    Injection &injection = injections_[number];
    if (injection.done) continue;
    if (injection.trigger.empty() ? cycle_ - run_cycle_ < injection.cycle : !injection.armed || cycle_ < injection.cycle)
      continue;
    injection.done = true;
    injected_ = true;
    int core = core_index(injection.core);
    if (core < 0 || core >= probes_.cores) {
      fail("inject: no %s core in this design", injection.core.c_str());
      continue;
    }
    const std::string &signal = injection.signal;
    std::mt19937_64 random(options_.seed ^ (0xF1A5ull + number));
    std::vector<Probe> &state = probes_.state[core];
    bool flipped = false;
    for (int attempt = 0; attempt < 200 && !flipped; attempt++) {
      size_t index = 0;
      if (signal == "random") {
        index = random() % state.size();
      } else if (signal[0] == '~') {
        std::vector<size_t> matches;
        for (size_t i = 0; i < state.size(); i++)
          if (state[i].name.find(signal.substr(1), probes_.scope[core].size()) != std::string::npos)
            matches.push_back(i);
        if (matches.empty()) {
          fail("inject: no state signal of core %d matches %s", core, signal.c_str());
          return;
        }
        index = matches[random() % matches.size()];
      } else {
        bool found = false;
        for (size_t i = 0; i < state.size(); i++)
          if (state[i].name == probes_.scope[core] + "." + signal) {
            index = i;
            found = true;
          }
        if (!found) {
          fail("inject: %s not found in core %d", signal.c_str(), core);
          return;
        }
      }
      int bit = injection.bit == "random" ? int(random() % state[index].width) : int(parse_number(injection.bit));
      std::vector<uint32_t> before, after;
      probes_.read_words(state[index], before);
      probes_.flip(core, index, bit);
      top_->eval();
      probes_.read_words(state[index], after);

      // a signal that snaps back is combinational, not a flop, so another one is drawn. The bound
      // checkers are switched off after a flip, because the flip itself breaks their invariants.
      // Their cover points keep counting, so that coverage runs see the recovery that follows.
      if (before != after) {
        inject_cycle_ = cycle_;
        context_->assertOnClear(std::numeric_limits<VerilatedAssertType_t>::max(), kChecks);
        note("inject: flipped %s bit %d", state[index].name.c_str(), bit);
        flipped = true;
      } else if (signal != "random" && signal[0] != '~') {
        fail("inject: %s is not a flop", signal.c_str());
        return;
      }
    }
    if (!flipped) fail("inject: no flop found to flip");
  }
}

void Testbench::write_trace() {
  std::string path = options_.out_dir + "/rtl_trace.txt";
  FILE *out = fopen(path.c_str(), "w");
  if (!out) {
    fail("cannot write %s", path.c_str());
    return;
  }
  for (const RetireEvent &event : trace_) {
    uint32_t insn = (event.insn & 3) == 3 ? event.insn : (event.insn & 0xFFFF);
    if (event.trap_kind == 1)
      fprintf(out, "%016lx exception %d %016lx\n", event.pc, event.cause, event.tval);
    else if (event.trap_kind == 2)
      fprintf(out, "%016lx interrupt %d\n", event.pc, event.cause);
    else if (event.trap_kind == 3)
      fprintf(out, "%016lx debug %d\n", event.pc, event.cause);
    else if (event.input_read)
      fprintf(out, "%016lx %08x input x%d %016lx\n", event.pc, insn, event.rd, event.value);
    else if (event.rd)
      fprintf(out, "%016lx %08x x%d %016lx\n", event.pc, insn, event.rd, event.value);
    else
      fprintf(out, "%016lx %08x\n", event.pc, insn);
  }
  fclose(out);
}

void Testbench::finish_checks() {
  // write data on AXI is the store data the main core presented
  size_t write_index = 0;
  for (const AxiAccess &access : axi_->log()) {
    if (!access.write) continue;
    if (write_index < expected_write_data_.size() && access.data != expected_write_data_[write_index])
      fail("gate: AXI write %zu to 0x%08x carries 0x%lx, the main core presented 0x%lx", write_index, access.addr,
           access.data, expected_write_data_[write_index]);
    write_index++;
  }

  // safety outputs and status
  bool slverr = false;
  uint32_t status = apb_read(kApbRegs + kRegFaultStatus, &slverr);
  if (slverr) fail("status: FAULT_STATUS read answered PSLVERR");
  uint32_t hold = apb_read(kApbRegs + kRegCkptHold);
  uint32_t run_cycles = apb_read(kApbRegs + kRegRunCycles);
  std::stringstream expected_registers(options_.expect_reg);
  for (std::string pair; std::getline(expected_registers, pair, ',');) {
    size_t colon = pair.find(':');
    uint32_t offset = uint32_t(parse_number(pair.substr(0, colon)));
    uint32_t want = colon == std::string::npos ? 0 : uint32_t(parse_number(pair.substr(colon + 1)));
    uint32_t seen = apb_read(kApbRegs + offset, &slverr);
    if (slverr || seen != want) fail("status: register 0x%03x reads 0x%08x, expected 0x%08x", offset, seen, want);
  }
  uint32_t selftest = apb_read(kApbRegs + kRegSelftestStatus);
  if (!(selftest & 1) || (selftest & 2) || (selftest >> 16) == 0)
    fail("selftest: SELFTEST_STATUS 0x%08x, expected BOOT_DONE, no FAIL and at least one round", selftest);
  note("status: FAULT_STATUS 0x%08x CKPT_HOLD %u RUN_CYCLES %u", status, hold, run_cycles);
  if (run_cycles) printf("overhead: %u of %u cycles held for checkpoints (%.2f%%)\n", hold, run_cycles,
                         100.0 * hold / run_cycles);

  // safe state expected from a fault that is not an alarm, such as the watchdog
  if (options_.expect_safe) {
    if (!safe_state_seen_)
      fail("safety: safe_state never asserted");
    else if (options_.safe_at && safe_state_cycle_ - run_cycle_ != options_.safe_at)
      fail("safety: safe_state %lu cycles after the run bit, expected %lu", safe_state_cycle_ - run_cycle_,
           options_.safe_at);
    if ((status & options_.expect_safe) != options_.expect_safe)
      fail("status: FAULT_STATUS 0x%08x lacks 0x%08x", status, options_.expect_safe);
    if (!episodes_.empty() && !options_.expect_alarm)
      fail("compare: cores diverged at cycle %lu", episodes_[0].divergence);
    if (err_toggles_after_safe_) fail("safety: err_pin toggled %lu times in safe state", err_toggles_after_safe_);
    printf("outcome: safe state\n");
    return;
  }

  if (options_.expect_fault_irq != bool(top_->fault_irq))
    fail("safety: fault_irq is %d at the end, expected %d", top_->fault_irq, options_.expect_fault_irq);
  if (fault_irq_seen_ && !options_.expect_fault_irq) fail("safety: fault_irq rose at cycle %lu", fault_irq_cycle_);
  if (running_ && !safe_state_seen_ && cycle_ - run_cycle_ > 2 * options_.errpin_period && err_toggles_ < 2)
    fail("safety: err_pin toggled %lu times in %lu cycles", err_toggles_, cycle_ - run_cycle_);
  if (err_toggles_) note("safety: first err_pin change %lu cycles after the run bit write", first_toggle_cycle_ - run_cycle_);

  if (!options_.expect_alarm) {
    if (!episodes_.empty())
      fail("compare: cores diverged at cycle %lu on %s without an injected fault", episodes_[0].divergence,
           episodes_[0].signal.c_str());
    if (!third_episodes_.empty())
      fail("compare: third core diverged at cycle %lu on %s without an injected fault", third_episodes_[0].driven,
           third_episodes_[0].signal.c_str());
    if (safe_state_seen_) fail("safety: safe_state asserted at cycle %lu", safe_state_cycle_);
    if (alarm_seen_) fail("safety: alarm at cycle %lu", alarm_cycle_);
    if (!third_alarm_cycles_.empty()) fail("safety: third-core alarm at cycle %lu", third_alarm_cycles_[0]);
    if (status != options_.expect_status)
      fail("status: FAULT_STATUS 0x%08x, expected 0x%08x", status, options_.expect_status);
    if (rollback_build_ && !safe_state_seen_) check_rollback_status();
    return;
  }

  // injected faults: detection exactly 4 cycles after each first divergent output, and in triple-core
  // mode 2 cycles after the third core's own
  if (episodes_.empty() && third_episodes_.empty()) {
    note("compare: the injected fault never reached a core output (masked)");
    if (status & (1u << kFaultAlarm | 1u << kFaultAlarmThird)) fail("status: ALARM set although no output diverged");
    return;
  }
  if (!episodes_.empty())
    note("inject: first divergent main output cycle is %ld cycles after the flip",
         long(episodes_.back().divergence - inject_cycle_));
  for (const Episode &episode : episodes_) {
    bool found = false;
    for (uint64_t alarm : alarm_cycles_) found |= alarm == episode.divergence + 4;
    if (!probes_.alarm.handle) {
      fail("safety: no alarm signal found, so the detection latency cannot be measured");
    } else if (!found) {
      uint64_t next = 0;
      for (uint64_t alarm : alarm_cycles_)
        if (!next && alarm >= episode.divergence) next = alarm;
      if (!next)
        fail("safety: outputs diverged at cycle %lu but no alarm followed", episode.divergence);
      else
        fail("safety: alarm %lu cycles after the divergence of %s, expected exactly 4", next - episode.divergence,
             episode.signal.c_str());
    } else {
      printf("latency: alarm 4 cycles after divergence of %s\n", episode.signal.c_str());
    }
  }
  for (const ThirdEpisode &episode : third_episodes_) {
    bool found = false;
    for (uint64_t alarm : third_alarm_cycles_) found |= alarm == episode.driven + 2;
    if (!probes_.third_alarm.handle) {
      fail("safety: no third-core alarm signal found, so its latency cannot be measured");
    } else if (!found) {
      uint64_t next = 0;
      for (uint64_t alarm : third_alarm_cycles_)
        if (!next && alarm >= episode.driven) next = alarm;
      if (!next)
        fail("safety: third core diverged at cycle %lu but no third-core alarm followed", episode.driven);
      else
        fail("safety: third-core alarm %lu cycles after the divergence of %s, expected exactly 2",
             next - episode.driven, episode.signal.c_str());
    } else {
      printf("latency: third-core alarm 2 cycles after divergence of %s\n", episode.signal.c_str());
    }
  }
  if (!episodes_.empty() && !(status & (1u << kFaultAlarm))) fail("status: FAULT_STATUS.ALARM not set after an alarm");
  if (!third_episodes_.empty() && !(status & (1u << kFaultAlarmThird)))
    fail("status: FAULT_STATUS.ALARM_THIRD not set after a third-core alarm");
  if (status & (1u << kFaultCmpPair | 1u << kFaultSelftest))
    fail("status: FAULT_STATUS 0x%08x reports a comparator fault for a real mismatch", status);
  if (options_.expect_status_given && status != expected_fault_status(options_.expect_status))
    fail("status: FAULT_STATUS 0x%08x, expected 0x%08x", status, expected_fault_status(options_.expect_status));

  if (safe_state_seen_) printf("outcome: safe state\n");
  if (rollback_build_) {
    size_t rolled = 0, forward = 0;
    for (const Rollback &recovery : rollbacks_) (recovery.forward ? forward : rolled) += recovery.done;
    if (safe_state_seen_) fail("safety: safe_state asserted although the build has the rollback path");
    if ((rolled || !triple_) && !(status & (1u << kFaultRecovered)))
      fail("status: FAULT_STATUS.RECOVERED not set after rollback");
    if (forward && !(status & (1u << kFaultForward)))
      fail("status: FAULT_STATUS.FORWARD not set after a forward recovery");
    if (triple_ && !rolled && (status & (1u << kFaultRecovered)))
      fail("status: FAULT_STATUS.RECOVERED set, but every recovery was forward");
    if (status & kFatalFaults) fail("status: FAULT_STATUS 0x%08x has a fatal fault after rollback", status);
    if (!safe_state_seen_) check_rollback_status();
  } else {
    if (!safe_state_seen_)
      fail("safety: alarm without rollback path did not assert safe_state");
    else if (safe_state_cycle_ != episodes_[0].divergence + 5)
      fail("safety: safe_state %lu cycles after the divergence, expected 5", safe_state_cycle_ - episodes_[0].divergence);
    if (!(status & (1u << kFaultAlarmFatal))) fail("status: FAULT_STATUS.ALARM_FATAL not set");
    if (err_toggles_after_safe_) fail("safety: err_pin toggled %lu times in safe state", err_toggles_after_safe_);
  }
}

// A test list value of FAULT_STATUS written for lockstep mode, run in triple-core mode, has its alarm
// and recovery bits taken from the recoveries that the testbench predicted: ALARM for a main/checker
// alarm, ALARM_THIRD for a third-core alarm, RECOVERED for a rollback and FORWARD for a forward one.
uint32_t Testbench::expected_fault_status(uint32_t given) const {
  if (!triple_ || !options_.status_from_lockstep) return given;
  uint32_t bits = 1u << kFaultAlarm | 1u << kFaultRecovered | 1u << kFaultAlarmThird | 1u << kFaultForward;
  uint32_t result = given & ~bits;
  for (const Rollback &recovery : rollbacks_) {
    result |= 1u << (recovery.third_alarm ? kFaultAlarmThird : kFaultAlarm);
    if (recovery.done) result |= 1u << (recovery.minority >= 0 ? kFaultForward : kFaultRecovered);
  }
  return result;
}

int Testbench::run() {
  if (!elf_.load(options_.elf)) {
    fail("cannot load ELF %s", options_.elf.c_str());
    return 1;
  }
  Options &options = const_cast<Options &>(options_);
  if (elf_.symbols.count("cw_end_store")) options.end_pc = uint32_t(elf_.symbols["cw_end_store"]);
  std::vector<std::string *> triggers;
  for (Injection &injection : injections_) triggers.push_back(&injection.trigger);
  for (Pulse &pulse : pulses_) triggers.push_back(&pulse.trigger);
  for (std::string *trigger : triggers) {
    if (trigger->empty() || (*trigger)[0] != '@') continue;
    std::string name = trigger->substr(1);
    if (!elf_.symbols.count(name)) {
      fail("inject: no symbol %s in the program", name.c_str());
      return 1;
    }
    char key[32];
    snprintf(key, sizeof key, "pc:0x%lx", elf_.symbols[name]);
    *trigger = key;
  }

  // a falling edge of both resets clears the random initial state before the first clock edge
  top_->clk = 0;
  top_->por_n = 1;
  top_->rst_n = 1;
  top_->eval();
  top_->por_n = 0;
  top_->rst_n = 0;
  top_->eval();
  if (!probes_.discover(options_.alarm_signal)) return 1;
  if (options_.verbose) probes_.list(stdout);
  if (probes_.outputs[0].empty() || probes_.outputs[0].size() != probes_.outputs[1].size())
    fail("vpi: core outputs not found (%zu main, %zu checker)", probes_.outputs[0].size(),
         probes_.outputs[1].size());
  if (probes_.has_third() && probes_.outputs[kCoreThird].size() != probes_.outputs[0].size())
    fail("vpi: %zu outputs found on the third core, %zu on the main core", probes_.outputs[kCoreThird].size(),
         probes_.outputs[0].size());
  if (probes_.has_third() && !probes_.third_alarm.handle) fail("vpi: no third-core alarm cmp_third_alarm found");

  reset();
  if (!boot()) return 1;

  // run until the end marker retires, safe state settles, or the watchdog fires
  uint64_t stop_at = 0;
  bool reset_done = options_.reset_at.empty();
  while (true) {
    tick();
    uint64_t elapsed = cycle_ - run_cycle_;
    if (!reset_done) {
      // cycle:func|por:length, counted from the run bit
      std::vector<std::string> fields;
      std::stringstream spec(options_.reset_at);
      for (std::string field; std::getline(spec, field, ':');) fields.push_back(field);
      if (fields.size() != 3 || (fields[1] != "func" && fields[1] != "por")) {
        fail("reset: cannot parse %s", options_.reset_at.c_str());
        break;
      }
      if (elapsed >= parse_number(fields[0])) {
        reset_done = true;
        reset_pulse(fields[1] == "por", parse_number(fields[2]));
        if (!boot()) break;
        continue;
      }
    }
    if (elapsed >= options_.timeout) {
      fail("watchdog: no end of test after %lu cycles", elapsed);
      break;
    }
    if (failure_count() > 20) break;
    if (!stop_at && axi_->end_seen()) stop_at = cycle_ + options_.drain;
    if (!stop_at && safe_state_seen_) stop_at = cycle_ + 500;
    if (axi_->end_seen() && end_retired_) break;
    if (stop_at && cycle_ >= stop_at) break;
  }
  note("run: stopped after %lu cycles", cycle_ - run_cycle_);

  if ((!options_.expect_alarm || rollback_build_) && !options_.expect_safe) {
    if (!axi_->end_seen())
      fail("end: the program never wrote the end marker");
    else if (axi_->end_code() != 0)
      fail("end: the program reported failure code 0x%lx", axi_->end_code());
    else if (!end_retired_)
      fail("end: the end store never retired on the main core");
  }
  if (!options_.axi_expect.empty()) axi_->check_expected(options_.axi_expect);
  axi_->write_log(options_.out_dir + "/axi_log.txt");
  write_trace();
  if (options_.cosim && end_retired_) {
    size_t compared = 0;
    std::string difference = cosimulate(elf_, trace_, axi_->log(), debug_addr_, compared);
    if (!difference.empty())
      fail("cosim: %s", difference.c_str());
    else
      printf("cosim: %zu retire events equal to spike\n", compared);
  }
  if (end_retired_ && !safe_state_seen_) check_device_stream();
  if (rollback_build_ && !safe_state_seen_) check_checkpoints();
  finish_checks();
  note("gate: %lu AXI requests checked", gate_checked_);
  if (device_wait_events_) note("coverage: %lu cycles with an interrupt or debug request during a device wait", device_wait_events_);
  return failure_count() ? 1 : 0;
}

int main(int argc, char **argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->debug(0);
  context->assertOn(false);

  Options options;
  std::string value;
  if (plusarg(argc, argv, "elf", value)) options.elf = value;
  if (plusarg(argc, argv, "out", value)) options.out_dir = value;
  if (plusarg(argc, argv, "seed", value)) options.seed = parse_number(value);
  if (plusarg(argc, argv, "timeout", value)) options.timeout = parse_number(value);
  if (plusarg(argc, argv, "lat", value)) {
    options.lat_min = int(parse_number(value));
    size_t colon = value.find(':');
    options.lat_max = colon == std::string::npos ? options.lat_min : int(parse_number(value.substr(colon + 1)));
  }
  if (plusarg(argc, argv, "ready", value)) options.ready_pct = int(parse_number(value));
  if (plusarg(argc, argv, "slow", value)) options.slow_latency = int(parse_number(value));
  if (plusarg(argc, argv, "axi_expect", value)) options.axi_expect = value;
  if (plusarg(argc, argv, "irq_ext", value)) options.irq_ext = value;
  if (plusarg(argc, argv, "irq_soft", value)) options.irq_soft = value;
  if (plusarg(argc, argv, "debug_req", value)) options.debug_req = value;
  if (plusarg(argc, argv, "mtime_step", value)) options.mtime_step = parse_number(value);
  if (plusarg(argc, argv, "mtime_div", value)) options.mtime_div = parse_number(value) ? parse_number(value) : 1;
  if (plusarg(argc, argv, "inject", value)) options.inject = value;
  if (plusarg(argc, argv, "alarm_signal", value)) options.alarm_signal = value;
  if (plusarg(argc, argv, "expect_alarm", value)) options.expect_alarm = true;
  if (plusarg(argc, argv, "expect_status", value)) {
    options.expect_status = uint32_t(parse_number(value));
    options.expect_status_given = true;
  }
  if (plusarg(argc, argv, "expect_rollbacks", value)) options.expect_rollbacks = int(parse_number(value));
  if (plusarg(argc, argv, "pulse", value)) options.pulse = value;
  if (plusarg(argc, argv, "expect_tap_at", value)) options.expect_tap_at = value;
  if (plusarg(argc, argv, "expect_reuse", value)) options.expect_reuse = true;
  if (plusarg(argc, argv, "expect_invalid_tap", value)) options.expect_invalid_tap = true;
  if (plusarg(argc, argv, "expect_quiet_replay", value)) options.expect_quiet_replay = true;
  if (plusarg(argc, argv, "verbose", value)) options.verbose = true;
  if (plusarg(argc, argv, "cosim", value)) options.cosim = true;
  if (plusarg(argc, argv, "reset_at", value)) options.reset_at = value;
  if (plusarg(argc, argv, "expect_fault_irq", value)) options.expect_fault_irq = true;
  if (plusarg(argc, argv, "apb_strict", value)) options.apb_strict = true;
  if (plusarg(argc, argv, "expect_reg", value)) options.expect_reg = value;
  if (plusarg(argc, argv, "expect_safe", value)) options.expect_safe = uint32_t(parse_number(value));
  if (plusarg(argc, argv, "safe_at", value)) options.safe_at = parse_number(value);
  if (plusarg(argc, argv, "apb", value)) options.apb_setup = value;
  if (plusarg(argc, argv, "ckpt_interval", value)) options.ckpt_interval = uint32_t(parse_number(value));
  if (plusarg(argc, argv, "bus_timeout", value)) options.bus_timeout = uint32_t(parse_number(value));
  if (plusarg(argc, argv, "triple", value)) options.triple = true;
  if (plusarg(argc, argv, "expect_forward", value)) options.expect_forward = int(parse_number(value));
  if (plusarg(argc, argv, "expect_minority", value)) options.expect_minority = value;
  if (plusarg(argc, argv, "expect_fallback", value)) options.expect_fallback = int(parse_number(value));
  if (plusarg(argc, argv, "expect_recoveries", value)) options.expect_recoveries = int(parse_number(value));
  if (plusarg(argc, argv, "status_from_lockstep", value)) options.status_from_lockstep = true;
  if (options.elf.empty()) {
    fprintf(stderr, "usage: Vcw_dcls_top +elf=<program> [+out=<dir>] [+seed=<n>] ...\n");
    return 2;
  }

  Testbench bench(options, context.get());
  int result = bench.run();
  // the counters live in the model, so they are written before it is destroyed
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  printf("%s\n", result ? "TEST FAILED" : "TEST PASSED");
  return result;
}
