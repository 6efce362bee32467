#include <fcntl.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <csignal>
#include <deque>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>

#include "campaign.h"
#include "verilated_vpi.h"

extern bool quiet;

namespace {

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

uint64_t mix(uint64_t hash, uint64_t value) {
  hash ^= value + 0x9E3779B97F4A7C15ull + (hash << 6) + (hash >> 2);
  return hash * 0xFF51AFD7ED558CCDull;
}

bool same_access(const AxiAccess &a, const AxiAccess &b) {
  return a.write == b.write && a.addr == b.addr && a.size == b.size && a.data == b.data && a.resp == b.resp;
}

bool same_event(const RetireEvent &a, const RetireEvent &b) {
  return a.step == b.step && a.pc == b.pc && a.insn == b.insn && a.rd == b.rd && a.value == b.value &&
         a.trap_kind == b.trap_kind && a.cause == b.cause && a.tval == b.tval && a.input_read == b.input_read;
}

// direct read of a model variable, found through the scope tables that --public-flat-rw generates
struct FastRead {
  const uint8_t *data = nullptr;
  int width = 0;
  bool fold = false;
};

struct Settings {
  Options options;
  std::string mode = "campaign";
  std::string flops;
  std::string island;
  std::string plan;
  std::string results;
  std::string golden_file;
  int jobs = 1;
  uint64_t wall = 600;
  uint32_t undo_fill = 250;
  uint64_t drain = kEndDrain;
  uint64_t flip_advance = 6;
  bool triple = false;
  bool boot_reset = false;
  int flip_core = 0;
  std::string flip_point = "tap";
  std::string expect = "rollback";
};

// what one run saw, from the flip to its end
struct Observation {
  bool flipped = false;
  uint64_t flip_cycle = 0;
  uint64_t main_divergence = 0, checker_divergence = 0;
  uint64_t third_divergence = 0;
  bool main_diverged = false, checker_diverged = false, third_diverged = false;
  std::string main_signal, checker_signal, third_signal;
  bool alarm = false;
  uint64_t alarm_cycle = 0;
  bool third_alarm = false;
  uint64_t third_alarm_cycle = 0;
  // the first alarm of either kind, which starts the recovery
  bool started = false;
  uint64_t start_cycle = 0;
  bool safe = false;
  uint64_t safe_cycle = 0;
  bool ended = false;
  uint64_t end_cycle = 0;
  bool converged = false;
  bool hang = false;
  // a forward recovery from a point past the end store, whose state is taken again once it has settled
  bool past_end = false;
  uint64_t first_retire_after_alarm = 0;
  uint64_t resume_step = 0;
  bool retired_after_alarm = false;
};

class Bench {
 public:
  Bench(const Settings &settings, VerilatedContext *context)
      : settings_(settings), options_(settings.options), context_(context), top_(new Vcw_dcls_top(context)) {
    axi_.reset(new AxiSlave(top_.get(), options_));
    apb_.reset(new ApbMaster(top_.get()));
    irq_ext_.parse(options_.irq_ext);
    irq_soft_.parse(options_.irq_soft);
    debug_req_.parse(options_.debug_req);
  }
  ~Bench() { top_->final(); }

  bool setup();
  bool boot();
  bool run_golden(GoldenRun &golden);
  int run_campaign(const GoldenRun &golden, std::vector<Flip> &flips);
  int run_recovery(const GoldenRun &golden);

 private:
  void tick();
  void reset();
  uint32_t apb_read(uint32_t addr, bool *slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data);
  void read_outputs(int core, std::vector<uint32_t> &words) const;
  uint64_t state_hash() const;
  void snapshot(FinalState &state) const;
  void monitor();
  void verify_events(uint64_t now, bool alarm, bool third_alarm);
  bool read_event(const Probe *const *port, RetireEvent &event) const;
  bool functional_reset_with_mode();
  bool apply_flip(const Flip &flip);
  void follow(const Flip &flip, const GoldenRun &golden, uint64_t limit);
  std::string classify(const Flip &flip, const GoldenRun &golden);
  std::string first_difference(int core, const std::vector<uint32_t> &seen, const uint32_t *want) const;
  uint64_t run_cycle() const { return cycle_ - run_start_; }

  const Settings &settings_;
  const Options &options_;
  VerilatedContext *context_;
  std::unique_ptr<Vcw_dcls_top> top_;
  std::unique_ptr<AxiSlave> axi_;
  std::unique_ptr<ApbMaster> apb_;
  CoreProbes probes_;
  ElfImage elf_;
  Windows irq_ext_, irq_soft_, debug_req_;
  std::vector<Flop> flops_;
  std::vector<vpiHandle> dtcm_words_;
  std::vector<const Probe *> gprs_;
  vpiHandle alarm_ = nullptr;
  vpiHandle third_alarm_ = nullptr;
  int cores_ = 2;
  const Probe *retire_[11] = {};
  const Probe *third_retire_[11] = {};
  const Probe *device_valid_ = nullptr;
  bool device_last_ = false;
  bool device_pending_ = false;
  uint64_t device_start_ = 0;
  const Probe *tap_valid_ = nullptr;
  const Probe *store_valid_ = nullptr;
  const Probe *store_write_ = nullptr;
  const Probe *store_amo_ = nullptr;
  const Probe *store_addr_ = nullptr;
  bool last_store_ = false;
  uint64_t max_step_ = 0;
  bool trace_started_ = false;
  uint64_t end_step_ = 0;
  uint64_t last_store_address_ = 0;

  uint64_t cycle_ = 0;
  uint64_t run_start_ = 0;
  uint64_t mtime_ = 0;
  bool running_ = false;
  bool in_reset_ = true;

  // per-cycle bookkeeping of the current run
  GoldenRun *recording_ = nullptr;
  const GoldenRun *reference_ = nullptr;
  Observation seen_;
  std::vector<RetireEvent> trace_;
  struct Unverified {
    uint64_t cycle;
    RetireEvent event;
    bool end;
    FinalState state;
  };
  std::deque<Unverified> unverified_;
  bool last_alarm_ = false;
  FinalState final_;
  FinalState settled_;
  std::vector<uint32_t> main_words_, checker_words_, third_words_;
  std::vector<FastRead> fast_[3];
};

bool Bench::setup() {
  if (!elf_.load(options_.elf)) {
    fail("cannot load ELF %s", options_.elf.c_str());
    return false;
  }
  Options &options = const_cast<Options &>(options_);
  if (elf_.symbols.count("cw_end_store")) options.end_pc = uint32_t(elf_.symbols["cw_end_store"]);
  if (!options.end_pc) {
    fail("program has no cw_end_store symbol");
    return false;
  }

  top_->clk = 0;
  top_->por_n = 1;
  top_->rst_n = 1;
  top_->eval();
  top_->por_n = 0;
  top_->rst_n = 0;
  top_->eval();
  if (!probes_.discover("")) return false;
  if (settings_.mode == "list")
    for (const Probe &probe : probes_.outputs[0]) printf("output %s %d\n", probe.name.c_str(), probe.width);
  if (probes_.outputs[0].empty() || probes_.outputs[0].size() != probes_.outputs[1].size()) {
    fail("vpi: core outputs not found (%zu main, %zu checker)", probes_.outputs[0].size(), probes_.outputs[1].size());
    return false;
  }
  if (settings_.triple) {
    if (!probes_.has_third() || probes_.outputs[kCoreThird].size() != probes_.outputs[0].size()) {
      fail("vpi: triple-core mode requested, but the model has no third core with the main core's outputs");
      return false;
    }
    cores_ = 3;
  }

  // flop population from the elaboration
  std::ifstream listing(settings_.flops);
  if (!listing) {
    fail("cannot read the flop list %s", settings_.flops.c_str());
    return false;
  }
  for (std::string line; std::getline(listing, line);) {
    if (line.empty() || line[0] == '#') continue;
    std::stringstream fields(line);
    std::string core, signal, width, bits;
    std::getline(fields, core, '\t');
    std::getline(fields, signal, '\t');
    std::getline(fields, width, '\t');
    std::getline(fields, bits, '\t');
    Flop flop{core_index(core), signal, int(parse_number(width)), {}};
    if (flop.core < 0) {
      fail("flop list: unknown core %s", core.c_str());
      return false;
    }
    // the third core is held in reset outside triple-core mode
    if (flop.core >= cores_) continue;
    std::stringstream ranges(bits);
    for (std::string range; std::getline(ranges, range, ',');) {
      size_t dash = range.find('-');
      int first = int(parse_number(range.substr(0, dash)));
      int last = dash == std::string::npos ? first : int(parse_number(range.substr(dash + 1)));
      for (int bit = first; bit <= last; bit++) flop.bits.push_back(bit);
    }
    flop.probe = probes_.find(flop.core, signal);
    if (!flop.probe) {
      fail("vpi: flop %s of core %d not found in the model", signal.c_str(), flop.core);
      return false;
    }
    if (flop.probe->width != flop.width) {
      fail("vpi: flop %s is %d bits in the model and %d in the elaboration", signal.c_str(), flop.probe->width,
           flop.width);
      return false;
    }
    if (signal.find("regfile") != std::string::npos && flop.width == 64) gprs_.push_back(flop.probe);
    flops_.push_back(flop);
  }
  if (gprs_.size() != size_t(31 * cores_)) {
    fail("vpi: found %zu register file words in the flop list, expected %d", gprs_.size(), 31 * cores_);
    return false;
  }

  // alarm net and DTCM arrays, named by the elaboration
  std::ifstream island(settings_.island);
  for (std::string line; std::getline(island, line);) {
    std::stringstream fields(line);
    std::string kind, name;
    fields >> kind >> name;
    std::string full = "TOP.cw_dcls_top." + name;
    vpiHandle handle = vpi_handle_by_name(const_cast<char *>(full.c_str()), nullptr);
    if (!handle) {
      fail("vpi: %s not found in the model", full.c_str());
      return false;
    }
    if (kind == "alarm") alarm_ = handle;
    if (kind == "third_alarm") third_alarm_ = handle;
    if (kind == "dtcm") {
      vpiHandle words = vpi_iterate(vpiReg, handle);
      if (!words) words = vpi_iterate(vpiMemoryWord, handle);
      size_t before = dtcm_words_.size();
      while (words)
        if (vpiHandle word = vpi_scan(words))
          dtcm_words_.push_back(word);
        else
          break;
      if (dtcm_words_.size() == before) {
        fail("vpi: DTCM array %s has no words", full.c_str());
        return false;
      }
    }
  }
  if (!alarm_ || dtcm_words_.empty()) {
    fail("the island list %s names no alarm or no DTCM array", settings_.island.c_str());
    return false;
  }
  if (settings_.triple && !third_alarm_) {
    fail("the island list %s names no third-core alarm", settings_.island.c_str());
    return false;
  }

  const char *names[11][3] = {{"ret_valid", "", ""},         {"ret_pc", "", ""},
                              {"ret_insn", "", ""},          {"ret_rd", "ret_rd_idx", "ret_rd_addr"},
                              {"ret_rd_we", "", ""},         {"ret_rd_data", "ret_rd_value", ""},
                              {"ret_step", "", ""},          {"ret_trap_kind", "", ""},
                              {"ret_cause", "ret_trap_cause", ""}, {"ret_tval", "ret_trap_tval", ""},
                              {"ret_input_read", "", ""}};
  for (int i = 0; i < 11; i++) {
    for (const char *name : names[i]) {
      if (*name && !retire_[i]) retire_[i] = probes_.find(kCoreMain, name);
      if (*name && !third_retire_[i] && settings_.triple) third_retire_[i] = probes_.find(kCoreThird, name);
    }
    if (!retire_[i] || (settings_.triple && !third_retire_[i])) {
      fail("vpi: retire port signal %s not found on the main or the third core", names[i][0]);
      return false;
    }
  }
  for (const Probe &probe : probes_.outputs[0]) {
    std::string leaf = probe.name.substr(probes_.scope[0].size() + 1);
    if (leaf.find("tap") != std::string::npos && leaf.find("valid") != std::string::npos && probe.width == 1)
      tap_valid_ = &probe;
    if (leaf == "dmem_req_valid") store_valid_ = &probe;
    if (leaf == "dmem_req_write") store_write_ = &probe;
    if (leaf == "dmem_req_amo") store_amo_ = &probe;
    if (leaf == "dmem_req_addr") store_addr_ = &probe;
    if (leaf == "dev_req_valid") device_valid_ = &probe;
  }
  // direct reads of the outputs, checked once against the VPI values
  for (int core = 0; core < cores_; core++) {
    const VerilatedScope *scope = Verilated::threadContextp()->scopeFind(("TOP." + probes_.scope[core]).c_str());
    for (const Probe &probe : probes_.outputs[core]) {
      std::string leaf = probe.name.substr(probes_.scope[core].size() + 1);
      VerilatedVar *var = scope ? scope->varFind(leaf.c_str()) : nullptr;
      if (!var) {
        for (std::vector<FastRead> &reads : fast_) reads.clear();
        note("vpi: no direct access to %s, outputs are read through VPI", probe.name.c_str());
        core = cores_;
        break;
      }
      fast_[core].push_back({static_cast<const uint8_t *>(var->datap()), probe.width, leaf == "ckpt_tap_data"});
    }
  }
  if (!fast_[0].empty()) {
    std::vector<uint32_t> direct, through_vpi;
    for (int core = 0; core < cores_; core++) {
      read_outputs(core, direct);
      std::vector<FastRead> saved;
      saved.swap(fast_[core]);
      read_outputs(core, through_vpi);
      saved.swap(fast_[core]);
      if (direct != through_vpi) {
        fail("vpi: direct reads of the core outputs disagree with VPI");
        return false;
      }
    }
  }

  if (!tap_valid_ || !store_valid_ || !store_write_ || !store_amo_ || !store_addr_ || !device_valid_) {
    fail("vpi: the main core's state tap, DTCM or device request outputs were not found");
    return false;
  }
  return true;
}

void Bench::tick() {
  Vcw_dcls_top *t = top_.get();
  t->clk = 0;
  apb_->drive();
  axi_->drive();
  uint64_t since_run = running_ ? run_cycle() : ~0ull;
  bool live = running_ && !in_reset_;
  t->irq_ext = live && (irq_ext_.contains(since_run) || axi_->line(kExtLineAddr)) ? 1 : 0;
  t->irq_soft = live && (irq_soft_.contains(since_run) || axi_->line(kSoftLineAddr)) ? 1 : 0;
  t->debug_req = live && (debug_req_.contains(since_run) || axi_->line(kDebugLineAddr)) ? 1 : 0;
  t->irq_timer = live && mtime_ >= axi_->mtimecmp() ? 1 : 0;
  t->mtime = mtime_;
  t->eval();

  apb_->sample();
  axi_->sample(cycle_, in_reset_, false);
  if (running_ && !in_reset_) monitor();

  t->clk = 1;
  t->eval();
  context_->timeInc(1);
  cycle_++;
  if (cycle_ % options_.mtime_div == 0) mtime_ += options_.mtime_step;
}

void Bench::reset() {
  top_->por_n = 0;
  top_->rst_n = 0;
  in_reset_ = true;
  for (int i = 0; i < 16; i++) tick();
  top_->por_n = 1;
  top_->rst_n = 1;
  in_reset_ = false;
  tick();
}

uint32_t Bench::apb_read(uint32_t addr, bool *slverr) {
  auto op = apb_->post(false, addr, 0, 0);
  uint64_t start = cycle_;
  while (!op->done && cycle_ - start < 200000) tick();
  if (!op->done) fail("apb: read of 0x%05x never completed", addr);
  if (slverr) *slverr = op->slverr;
  return op->rdata;
}

bool Bench::apb_write(uint32_t addr, uint32_t data) {
  auto op = apb_->post(true, addr, data, 0xF);
  uint64_t start = cycle_;
  while (!op->done && cycle_ - start < 200000) tick();
  if (!op->done) fail("apb: write of 0x%05x never completed", addr);
  return op->done && !op->slverr;
}

bool Bench::boot() {
  reset();
  bool slverr = false;
  uint32_t id = apb_read(CW_APB_REGS_BASE + CW_REG_ID, &slverr);
  if (slverr || id != CW_ID_VALUE) {
    fail("boot: ID reads 0x%08x", id);
    return false;
  }
  uint64_t start = cycle_;
  while (!(apb_read(CW_APB_REGS_BASE + CW_REG_STATUS) & CW_STATUS_INIT_DONE_MASK))
    if (cycle_ - start > 20000) {
      fail("boot: STATUS.INIT_DONE not set");
      return false;
    }

  if ((settings_.triple || settings_.boot_reset) && !functional_reset_with_mode()) return false;

  // the programs never acknowledge a recovered fault, so the reaction timer is set to its longest time
  if (settings_.mode != "golden" && !apb_write(CW_APB_REGS_BASE + CW_REG_REACT_TIMEOUT, 0xFFFFFFFFu)) {
    fail("boot: REACT_TIMEOUT write answered PSLVERR");
    return false;
  }

  std::stringstream writes(options_.apb_setup);
  for (std::string pair; std::getline(writes, pair, ',');) {
    size_t colon = pair.find(':');
    if (colon == std::string::npos) {
      fail("apb: cannot parse %s", pair.c_str());
      return false;
    }
    std::string text = pair.substr(colon + 1);
    uint32_t data = uint32_t(parse_number(text));
    if (text[0] == '@') data = uint32_t(elf_.symbols[text.substr(1)]);
    if (!apb_write(CW_APB_REGS_BASE + uint32_t(parse_number(pair.substr(0, colon))), data)) {
      fail("apb: setup write %s answered PSLVERR", pair.c_str());
      return false;
    }
  }

  for (const auto &segment : elf_.segments) {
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
      auto op = apb_->post(true, addr, word, strb);
      while (!op->done) tick();
      if (op->slverr) {
        fail("boot: window write to 0x%05x answered PSLVERR", addr);
        return false;
      }
    }
  }

  if (options_.ckpt_interval && !apb_write(CW_APB_REGS_BASE + CW_REG_CKPT_INTERVAL, options_.ckpt_interval)) {
    fail("boot: CKPT_INTERVAL write of %u answered PSLVERR", options_.ckpt_interval);
    return false;
  }
  if (!apb_write(CW_APB_REGS_BASE + CW_REG_CTRL, CW_CTRL_RUN_MASK)) {
    fail("boot: CTRL.RUN write answered PSLVERR");
    return false;
  }
  running_ = true;
  run_start_ = cycle_;
  return true;
}

// MODE.TRIPLE takes effect at the release of the next functional reset, so one follows the write. A
// lockstep run that is compared cycle for cycle with a triple-mode run boots the same way, so that the
// AXI model's random draws and mtime meet the program at the same cycles.
bool Bench::functional_reset_with_mode() {
  bool built = apb_read(CW_APB_REGS_BASE + CW_REG_BUILD) & CW_BUILD_TRIPLE_MASK;
  if (settings_.triple && !built) {
    fail("boot: triple-core mode requested, but BUILD lacks TRIPLE");
    return false;
  }
  if (!apb_write(CW_APB_REGS_BASE + CW_REG_MODE, settings_.triple ? CW_MODE_TRIPLE_MASK : 0)) {
    fail("boot: MODE write answered PSLVERR");
    return false;
  }
  top_->rst_n = 0;
  in_reset_ = true;
  for (int i = 0; i < 6; i++) tick();
  top_->rst_n = 1;
  for (int i = 0; i < 3; i++) tick();
  in_reset_ = false;
  uint64_t start = cycle_;
  uint32_t status = 0;
  while (!((status = apb_read(CW_APB_REGS_BASE + CW_REG_STATUS)) & CW_STATUS_INIT_DONE_MASK))
    if (cycle_ - start > 20000) break;
  if (bool(status & CW_STATUS_TRIPLE_MASK) != settings_.triple || !(status & CW_STATUS_INIT_DONE_MASK)) {
    fail("boot: STATUS 0x%08x after the functional reset that follows the MODE write", status);
    return false;
  }
  return true;
}

// fold of the state tap as the comparator takes it: 64-bit word w rotated left by w, then XOR
static uint64_t tap_fold(const uint32_t *halves, int count) {
  uint64_t fold = 0;
  for (int word = 0; 2 * word < count; word++) {
    uint64_t value = halves[2 * word];
    if (2 * word + 1 < count) value |= uint64_t(halves[2 * word + 1]) << 32;
    int shift = word % 64;
    fold ^= shift ? (value << shift) | (value >> (64 - shift)) : value;
  }
  return fold;
}

// the state tap data is compared as its 64-bit fold, every other output bit for bit
void Bench::read_outputs(int core, std::vector<uint32_t> &words) const {
  words.clear();
  if (!fast_[core].empty()) {
    for (const FastRead &read : fast_[core]) {
      int bytes = read.width <= 8    ? 1
                  : read.width <= 16 ? 2
                  : read.width <= 32 ? 4
                  : read.width <= 64 ? 8
                                     : 4 * ((read.width + 31) / 32);
      int count = read.width <= 32 ? 1 : (read.width + 31) / 32;
      size_t base = words.size();
      words.resize(base + count, 0);
      memcpy(&words[base], read.data, size_t(bytes));
      if (read.fold) {
        uint64_t fold = tap_fold(&words[base], count);
        words.resize(base + 2);
        words[base] = uint32_t(fold);
        words[base + 1] = uint32_t(fold >> 32);
      }
    }
    return;
  }
  std::vector<uint32_t> tap;
  for (const Probe &probe : probes_.outputs[core]) {
    if (probe.name.size() < 14 || probe.name.compare(probe.name.size() - 14, 14, ".ckpt_tap_data") != 0) {
      probes_.read_words(probe, words);
      continue;
    }
    tap.clear();
    probes_.read_words(probe, tap);
    uint64_t fold = tap_fold(tap.data(), int(tap.size()));
    words.push_back(uint32_t(fold));
    words.push_back(uint32_t(fold >> 32));
  }
}

uint64_t Bench::state_hash() const {
  uint64_t hash = 0;
  std::vector<uint32_t> words;
  for (const Flop &flop : flops_) {
    words.clear();
    probes_.read_words(*flop.probe, words);
    for (uint32_t word : words) hash = mix(hash, word);
  }
  return hash;
}

void Bench::snapshot(FinalState &state) const {
  state.dtcm.clear();
  s_vpi_value value;
  value.format = vpiVectorVal;
  for (vpiHandle word : dtcm_words_) {
    vpi_get_value(word, &value);
    int count = (vpi_get(vpiSize, word) + 31) / 32;
    for (int i = 0; i < count; i++) state.dtcm.push_back(value.value.vector[i].aval);
  }
  state.gprs.clear();
  for (const Probe *probe : gprs_) probes_.read_words(*probe, state.gprs);
  state.axi = axi_->log();
  state.trace = trace_;
  state.end_code = axi_->end_code();
}

std::string Bench::first_difference(int core, const std::vector<uint32_t> &seen, const uint32_t *want) const {
  size_t word = 0;
  for (const Probe &probe : probes_.outputs[core]) {
    bool tap = probe.name.size() >= 14 && probe.name.compare(probe.name.size() - 14, 14, ".ckpt_tap_data") == 0;
    size_t count = tap ? 2 : (probe.width + 31) / 32;
    for (size_t i = 0; i < count; i++)
      if (seen[word + i] != want[word + i]) return probe.name.substr(probes_.scope[core].size() + 1);
    word += count;
  }
  return "?";
}

void Bench::monitor() {
  uint64_t now = run_cycle();

  // compared outputs of every core, against the fault-free run once a flip is in
  bool all_diverged = seen_.main_diverged && seen_.checker_diverged && (cores_ < 3 || seen_.third_diverged);
  bool need_outputs = recording_ || (seen_.flipped && !seen_.started && !all_diverged);
  if (need_outputs) {
    read_outputs(kCoreMain, main_words_);
    read_outputs(kCoreChecker, checker_words_);
    if (cores_ == 3) read_outputs(kCoreThird, third_words_);
  }
  if (recording_) {
    recording_->main_words = main_words_.size();
    recording_->checker_words = checker_words_.size();
    recording_->third_words = cores_ == 3 ? third_words_.size() : 0;
    recording_->outputs.insert(recording_->outputs.end(), main_words_.begin(), main_words_.end());
    recording_->outputs.insert(recording_->outputs.end(), checker_words_.begin(), checker_words_.end());
    if (cores_ == 3) recording_->outputs.insert(recording_->outputs.end(), third_words_.begin(), third_words_.end());
    if (tap_valid_ && probes_.read(*tap_valid_)) recording_->taps.push_back(now);
    // one entry per DTCM store or AMO, a request held over several cycles counted once
    bool store = probes_.read(*store_valid_) && (probes_.read(*store_write_) || probes_.read(*store_amo_));
    uint64_t address = probes_.read(*store_addr_);
    if (store && !(last_store_ && address == last_store_address_)) recording_->stores.push_back(now);
    last_store_ = store;
    last_store_address_ = address;
    if (now % kHashSpacing == 0) recording_->hashes.push_back(state_hash());

    // device access from its presentation to the retirement that follows its end
    bool device = probes_.read(*device_valid_);
    if (device && !device_last_) device_start_ = now;
    if (!device && device_last_) device_pending_ = true;
    device_last_ = device;
  } else if (need_outputs && reference_) {
    size_t stride = reference_->main_words + reference_->checker_words + reference_->third_words;
    bool past_end = (now + 1) * stride > reference_->outputs.size();
    const uint32_t *want = past_end ? nullptr : &reference_->outputs[now * stride];
    if (!seen_.main_diverged &&
        (past_end || memcmp(main_words_.data(), want, reference_->main_words * sizeof(uint32_t)) != 0)) {
      seen_.main_diverged = true;
      seen_.main_divergence = now;
      seen_.main_signal = past_end ? "(past the fault-free end)" : first_difference(0, main_words_, want);
    }
    if (!seen_.checker_diverged &&
        (past_end || memcmp(checker_words_.data(), want + reference_->main_words,
                            reference_->checker_words * sizeof(uint32_t)) != 0)) {
      seen_.checker_diverged = true;
      seen_.checker_divergence = now;
      seen_.checker_signal =
          past_end ? "(past the fault-free end)" : first_difference(1, checker_words_, want + reference_->main_words);
    }
    const uint32_t *third = past_end ? nullptr : want + reference_->main_words + reference_->checker_words;
    if (cores_ == 3 && !seen_.third_diverged &&
        (past_end || memcmp(third_words_.data(), third, reference_->third_words * sizeof(uint32_t)) != 0)) {
      seen_.third_diverged = true;
      seen_.third_divergence = now;
      seen_.third_signal = past_end ? "(past the fault-free end)" : first_difference(kCoreThird, third_words_, third);
    }
  }

  // alarm and safe state
  s_vpi_value value;
  value.format = vpiIntVal;
  vpi_get_value(alarm_, &value);
  bool alarm = value.value.integer != 0;
  bool alarm_rise = alarm && !seen_.alarm;
  if (alarm_rise) {
    seen_.alarm = true;
    seen_.alarm_cycle = now;
  }
  bool third_alarm = false;
  if (cores_ == 3) {
    vpi_get_value(third_alarm_, &value);
    third_alarm = value.value.integer != 0;
    if (third_alarm && !seen_.third_alarm) {
      seen_.third_alarm = true;
      seen_.third_alarm_cycle = now;
    }
  }
  if ((alarm || third_alarm) && !seen_.started) {
    seen_.started = true;
    seen_.start_cycle = now;
  }
  if (top_->safe_state && !seen_.safe) {
    seen_.safe = true;
    seen_.safe_cycle = now;
  }

  // retire stream of the main core, rolled-back stretches removed
  RetireEvent event{};
  if (read_event(retire_, event)) {
    if (recording_ && device_pending_) {
      device_pending_ = false;
      recording_->device_accesses++;
      recording_->device_cycles += now - device_start_;
    }

    // The first re-executed event repeats a step count already seen, and after a forward recovery the
    // count continues from the recovery point. Events that drain after the alarm continue the count, or
    // carry a flipped one, and the island never verifies them, so they are dropped until the resume.
    bool repeats = trace_started_ && event.step <= max_step_;
    bool continues = !trace_started_ || event.step == max_step_ + 1;
    bool draining = seen_.started && !seen_.retired_after_alarm;
    if (draining && now >= seen_.start_cycle + kResumeGap && (repeats || continues)) {
      seen_.retired_after_alarm = true;
      seen_.first_retire_after_alarm = now;
      seen_.resume_step = event.step;
      draining = false;
    }
    if (!draining) {
      max_step_ = trace_started_ ? std::max(max_step_, event.step) : event.step;
      trace_started_ = true;
      Unverified entry{now, event, false, {}};
      if (event.pc == options_.end_pc && event.trap_kind == 0) {
        entry.end = true;
        snapshot(entry.state);
      }
      unverified_.push_back(entry);
    }
  }
  verify_events(now, alarm, third_alarm);

  // The third core frozen at a main/checker alarm shows the event of the divergent cycle, which the
  // failed compare kept out of the stream. It is taken in, because a forward recovery from the third core
  // does not repeat it, and a rollback repeats it and so removes it again.
  RetireEvent donor{};
  if (alarm_rise && !seen_.third_alarm && cores_ == 3 && read_event(third_retire_, donor)) {
    if (!seen_.ended) {
      while (!trace_.empty() && trace_.back().step >= donor.step) trace_.pop_back();
      trace_.push_back(donor);
    }
    max_step_ = trace_started_ ? std::max(max_step_, donor.step) : donor.step;
    trace_started_ = true;
  }
}

bool Bench::read_event(const Probe *const *port, RetireEvent &event) const {
  if (!probes_.read(*port[0])) return false;
  event.pc = probes_.read(*port[1]);
  event.insn = uint32_t(probes_.read(*port[2]));
  bool write = probes_.read(*port[4]);
  event.rd = write ? int(probes_.read(*port[3])) : 0;
  event.value = event.rd ? probes_.read(*port[5]) : 0;
  event.step = probes_.read(*port[6]);
  event.trap_kind = int(probes_.read(*port[7]));
  event.cause = int(probes_.read(*port[8]));
  event.tval = probes_.read(*port[9]);
  event.input_read = probes_.read(*port[10]);
  return true;
}

// An event enters the trace four cycles after it retired, when its compare has passed. An alarm in
// cycle a discards every event of cycle a-4 or later, as the design's verified stream does, so a
// flipped retire port flop never sets the bounds of a rolled-back stretch. After a third-core alarm the
// compares made up to cycle a still count, so it discards the events of cycle a-1 or later.
void Bench::verify_events(uint64_t now, bool alarm, bool third_alarm) {
  uint64_t cut = ~0ull;
  if (third_alarm && now >= 1) cut = now - 1;
  if (alarm && now >= 4) cut = now - 4;
  if (cut != ~0ull) {
    bool dropped = false;
    while (!unverified_.empty() && unverified_.back().cycle >= cut) {
      unverified_.pop_back();
      dropped = true;
    }
    if (dropped && !last_alarm_) {
      max_step_ = trace_.empty() ? 0 : trace_.back().step;
      for (const Unverified &entry : unverified_) max_step_ = std::max(max_step_, entry.event.step);
    }
  }
  last_alarm_ = cut != ~0ull;
  while (!unverified_.empty() && unverified_.front().cycle + 4 <= now) {
    Unverified entry = std::move(unverified_.front());
    unverified_.pop_front();
    const RetireEvent &event = entry.event;

    // a rollback across the end store takes the end back
    if (seen_.ended && event.step <= end_step_) seen_.ended = false;
    if (seen_.ended) continue;
    while (!trace_.empty() && trace_.back().step >= event.step) trace_.pop_back();
    trace_.push_back(event);
    if (recording_ && event.trap_kind == 0) recording_->retired++;
    if (entry.end) {
      seen_.ended = true;
      seen_.end_cycle = entry.cycle;
      end_step_ = event.step;
      final_ = std::move(entry.state);
      final_.trace = trace_;
    }
  }
}

bool Bench::run_golden(GoldenRun &golden) {
  recording_ = &golden;
  seen_ = Observation();
  trace_.clear();
  unverified_.clear();
  last_alarm_ = false;
  uint64_t limit = options_.timeout;
  while (!(seen_.ended && run_cycle() >= seen_.end_cycle + settings_.drain)) {
    tick();
    if (seen_.safe || run_cycle() > limit || failure_count()) break;
  }
  recording_ = nullptr;
  if (!seen_.ended) {
    fail("golden: the fault-free run did not reach the end store (%lu cycles, safe_state %d, FAULT_STATUS 0x%08x)",
         run_cycle(), seen_.safe, apb_read(CW_APB_REGS_BASE + CW_REG_FAULT_STATUS));
    return false;
  }
  if (seen_.started || seen_.safe) {
    fail("golden: alarm or safe state in the fault-free run");
    return false;
  }
  if (final_.end_code != 0) {
    fail("golden: the program reported failure code 0x%lx", final_.end_code);
    return false;
  }
  golden.end_cycle = seen_.end_cycle;
  golden.final = final_;
  golden.ckpt_hold = apb_read(CW_APB_REGS_BASE + CW_REG_CKPT_HOLD);
  golden.run_cycles = apb_read(CW_APB_REGS_BASE + CW_REG_RUN_CYCLES);
  golden.ckpt_count = apb_read(CW_APB_REGS_BASE + CW_REG_CKPT_COUNT);
  golden.fault_status = apb_read(CW_APB_REGS_BASE + CW_REG_FAULT_STATUS);
  while (run_cycle() < seen_.end_cycle + kSettle) tick();
  snapshot(golden.settled);
  return failure_count() == 0;
}

bool Bench::apply_flip(const Flip &flip) {
  // planted DTCM flips check that the classification finds a corrupted final state
  if (flip.core < 0) {
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpiHandle word = dtcm_words_[flip.flop];
    vpi_get_value(word, &value);
    uint32_t before = value.value.vector[flip.bit / 32].aval;
    std::vector<s_vpi_vecval> copy(value.value.vector, value.value.vector + (vpi_get(vpiSize, word) + 31) / 32);
    copy[flip.bit / 32].aval ^= 1u << (flip.bit % 32);
    value.value.vector = copy.data();
    vpi_put_value(word, &value, nullptr, vpiNoDelay);
    top_->eval();
    vpi_get_value(word, &value);
    return value.value.vector[flip.bit / 32].aval != before;
  }
  const Flop &flop = flops_[flip.flop];
  std::vector<uint32_t> before, after;
  probes_.read_words(*flop.probe, before);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(flop.probe->handle, &value);
  std::vector<s_vpi_vecval> copy(value.value.vector, value.value.vector + before.size());
  copy[flip.bit / 32].aval ^= 1u << (flip.bit % 32);
  value.value.vector = copy.data();
  vpi_put_value(flop.probe->handle, &value, nullptr, vpiNoDelay);
  top_->eval();
  probes_.read_words(*flop.probe, after);
  return before != after;
}

// run a flipped copy to its end: the end store plus a drain, the safe state, convergence or the watchdog
void Bench::follow(const Flip &flip, const GoldenRun &golden, uint64_t limit) {
  reference_ = &golden;
  while (true) {
    tick();
    uint64_t now = run_cycle();
    // after an alarm only an end store retired after the resume ends the run
    bool resumed = seen_.retired_after_alarm && seen_.end_cycle >= seen_.first_retire_after_alarm;
    if (seen_.ended && now >= seen_.end_cycle + settings_.drain && (!seen_.started || resumed)) break;

    // A forward recovery from a point past the end store does not repeat it. The run then ends once the
    // resumed program has settled in its end loop, and that state is compared as well.
    if (seen_.ended && seen_.retired_after_alarm && seen_.resume_step > end_step_ &&
        now >= seen_.first_retire_after_alarm + kSettle) {
      seen_.past_end = true;
      snapshot(settled_);
      break;
    }
    if (seen_.safe && now >= seen_.safe_cycle + kSafeDrain) break;
    if (now > limit) {
      seen_.hang = true;
      break;
    }

    // identical core state and no divergent output so far means the rest of the run is the fault-free one,
    // which holds only for a flip inside the hashed core state
    bool quiet_so_far = !seen_.main_diverged && !seen_.checker_diverged && !seen_.third_diverged && !seen_.started;
    if (flip.core >= 0 && quiet_so_far && now > flip.cycle && now % kHashSpacing == 0 &&
        now / kHashSpacing < golden.hashes.size() && state_hash() == golden.hashes[now / kHashSpacing]) {
      seen_.converged = true;
      break;
    }
  }
}

std::string Bench::classify(const Flip &flip, const GoldenRun &golden) {
  // detection latency from the flipped core's first divergence, to the main/checker alarm for the main
  // core and the checker, and to the third-core alarm for the third core
  bool third = flip.core == kCoreThird;
  bool diverged = flip.core == kCoreMain      ? seen_.main_diverged
                  : flip.core == kCoreChecker ? seen_.checker_diverged
                                              : third && seen_.third_diverged;
  bool alarmed = third ? seen_.third_alarm : seen_.alarm;
  uint64_t alarm_cycle = third ? seen_.third_alarm_cycle : seen_.alarm_cycle;
  int64_t divergence = 0;
  std::string signal = "-";
  if (diverged) {
    divergence = flip.core == kCoreMain      ? int64_t(seen_.main_divergence)
                 : flip.core == kCoreChecker ? int64_t(seen_.checker_divergence) - 2
                                             : int64_t(seen_.third_divergence);
    signal = flip.core == kCoreMain ? seen_.main_signal : third ? seen_.third_signal : seen_.checker_signal;
  }
  std::string latency = "-";
  if (alarmed && diverged)
    latency = std::to_string(int64_t(alarm_cycle) - divergence);
  else if (seen_.started && !diverged)
    latency = "no-divergence";
  else if (diverged && !seen_.converged)
    latency = "no-alarm";

  // a converged run is the fault-free run from here on
  if (seen_.converged)
    return "masked\t" + latency + "\t" + signal + "\tconverged at cycle " + std::to_string(run_cycle());

  uint32_t status = apb_read(CW_APB_REGS_BASE + CW_REG_FAULT_STATUS);
  std::string outcome, detail;
  const FinalState &want = golden.final;
  const std::vector<AxiAccess> &log = seen_.ended ? final_.axi : axi_->log();
  bool axi_prefix = log.size() <= want.axi.size();
  for (size_t i = 0; axi_prefix && i < log.size(); i++) axi_prefix = same_access(log[i], want.axi[i]);

  std::vector<std::string> differences;
  if (seen_.ended) {
    if (final_.axi.size() != want.axi.size() || !axi_prefix) differences.push_back("AXI trace");
    if (final_.dtcm != want.dtcm) differences.push_back("DTCM");
    if (final_.gprs != want.gprs) differences.push_back("registers");
    bool trace_equal = final_.trace.size() == want.trace.size();
    for (size_t i = 0; trace_equal && i < want.trace.size(); i++)
      trace_equal = same_event(final_.trace[i], want.trace[i]);
    if (!trace_equal) differences.push_back("retire stream");
    if (final_.end_code) differences.push_back("end code " + std::to_string(final_.end_code));
  }
  if (seen_.past_end) {
    if (settled_.dtcm != golden.settled.dtcm) differences.push_back("DTCM after the resume");
    if (settled_.gprs != golden.settled.gprs) differences.push_back("registers after the resume");
    if (settled_.axi.size() != want.axi.size()) differences.push_back("AXI trace after the resume");
  }

  // An alarm that starts a recovery is reported. A third-core alarm in the two cycles after a
  // main/checker alarm carries that alarm's vote, and the other way round it sends the island to
  // rollback, so neither is required in FAULT_STATUS.
  bool alarm_status = status & CW_FAULT_ALARM_MASK;
  bool third_status = status & CW_FAULT_ALARM_THIRD_MASK;
  bool main_first = seen_.alarm && (!seen_.third_alarm || seen_.alarm_cycle <= seen_.third_alarm_cycle);
  bool third_first = seen_.third_alarm && (!seen_.alarm || seen_.third_alarm_cycle <= seen_.alarm_cycle);
  if (cores_ < 3 && alarm_status != seen_.alarm)
    differences.push_back("FAULT_STATUS.ALARM disagrees with the alarm net");
  if (cores_ == 3 && ((main_first && !alarm_status) || (!seen_.alarm && alarm_status)))
    differences.push_back("FAULT_STATUS.ALARM disagrees with the alarm net");
  if (cores_ == 3 && ((third_first && !third_status) || (!seen_.third_alarm && third_status)))
    differences.push_back("FAULT_STATUS.ALARM_THIRD disagrees with the third-core alarm net");

  uint32_t forward = cores_ == 3 ? apb_read(CW_APB_REGS_BASE + CW_REG_FORWARD_STATUS) : 0;
  int minority = int((forward & CW_FORWARD_MINORITY_MASK) >> CW_FORWARD_MINORITY_SHIFT);
  int fallback = int((forward & CW_FORWARD_FALLBACK_MASK) >> CW_FORWARD_FALLBACK_SHIFT);
  if (seen_.safe) {
    outcome = axi_prefix ? "safe" : "escape";
    char text[96];
    snprintf(text, sizeof text, "FAULT_STATUS 0x%08x, safe_state %ld cycles after the alarm", status,
             seen_.started ? long(seen_.safe_cycle) - long(seen_.start_cycle) : -1l);
    detail = text;
    if (!axi_prefix) detail += ", an AXI access before the safe state differs";
  } else if (seen_.hang) {
    outcome = "escape";
    detail = "hang, no end of program after " + std::to_string(run_cycle()) + " cycles";
  } else if (!seen_.ended) {
    outcome = "escape";
    detail = "run stopped before the end";
  } else if (!differences.empty()) {
    outcome = "escape";
    detail = "differs from the fault-free run:";
    for (const std::string &item : differences) detail += " " + item + ";";
  } else if (!seen_.started) {
    outcome = "masked";
    detail = "final state equal";
  } else if (status & CW_FAULT_RECOVERED_MASK) {
    outcome = "rolledback";
    detail = "ROLLBACK_COUNT " + std::to_string(apb_read(CW_APB_REGS_BASE + CW_REG_ROLLBACK_COUNT));
    if (cores_ == 3) detail += ", FALLBACK " + std::to_string(fallback);
  } else if (cores_ == 3 && (status & CW_FAULT_FORWARD_MASK) && minority == flip.core) {
    outcome = "forward";
    detail = std::string("minority ") + core_name(minority);
  } else if (cores_ == 3 && (status & CW_FAULT_FORWARD_MASK)) {
    outcome = "escape";
    detail = std::string("forward recovery with the ") + core_name(minority) + " core as the minority";
  } else {
    outcome = "escape";
    char text[80];
    snprintf(text, sizeof text, "alarm without RECOVERED%s, FAULT_STATUS 0x%08x", cores_ == 3 ? " or FORWARD" : "",
             status);
    detail = text;
  }
  if (outcome == "escape") {
    char text[128];
    snprintf(text, sizeof text, " (flip %lu, alarm %ld, resume %ld, end %ld)", flip.cycle,
             seen_.started ? long(seen_.start_cycle) : -1l,
             seen_.retired_after_alarm ? long(seen_.first_retire_after_alarm) : -1l,
             seen_.ended ? long(seen_.end_cycle) : -1l);
    detail += text;
  }
  return outcome + "\t" + latency + "\t" + signal + "\t" + detail;
}

int Bench::run_campaign(const GoldenRun &golden, std::vector<Flip> &flips) {
  int results = open(settings_.results.c_str(), O_WRONLY | O_CREAT | O_APPEND, 0644);
  if (results < 0) {
    fail("cannot open %s", settings_.results.c_str());
    return 1;
  }
  for (Flip &flip : flips) {
    flip.cycle = 1 + uint64_t(flip.position * double(golden.end_cycle - 1));
    if (flip.core < 0) {
      flip.flop = size_t(parse_number(flip.signal));
      if (flip.flop < dtcm_words_.size()) continue;
      dprintf(results, "%s\t-\terror\t-\t-\tDTCM word %s does not exist\n", flip.id.c_str(), flip.signal.c_str());
      flip.cycle = ~0ull;
      continue;
    }
    auto match = std::find_if(flops_.begin(), flops_.end(), [&](const Flop &flop) {
      return flop.core == flip.core && flop.signal == flip.signal;
    });
    if (match == flops_.end()) {
      dprintf(results, "%s\t-\terror\t-\t-\tflop %s not in the flop list\n", flip.id.c_str(), flip.signal.c_str());
      flip.cycle = ~0ull;
      continue;
    }
    flip.flop = size_t(match - flops_.begin());
  }
  std::stable_sort(flips.begin(), flips.end(), [](const Flip &a, const Flip &b) { return a.cycle < b.cycle; });
  uint64_t limit = golden.end_cycle + std::max<uint64_t>(50000, golden.end_cycle);

  std::map<pid_t, const Flip *> running;
  auto reap = [&](bool block) {
    int status = 0;
    pid_t pid = waitpid(-1, &status, block ? 0 : WNOHANG);
    if (pid <= 0) return;
    const Flip *flip = running[pid];
    running.erase(pid);
    if (!WIFEXITED(status) || WEXITSTATUS(status) != 0)
      dprintf(results, "%s\t%lu\terror\t-\t-\tsimulation of the flip died (status %d)\n", flip->id.c_str(),
              flip->cycle, status);
  };

  size_t next = 0;
  while (next < flips.size() && flips[next].cycle != ~0ull) {
    if (run_cycle() > golden.end_cycle) {
      fail("campaign: flip cycle %lu lies past the fault-free end", flips[next].cycle);
      break;
    }
    if (run_cycle() < flips[next].cycle) {
      tick();
      if (run_cycle() % kHashSpacing == 0 && run_cycle() / kHashSpacing < golden.hashes.size() &&
          state_hash() != golden.hashes[run_cycle() / kHashSpacing]) {
        fail("campaign: the replay left the fault-free run at cycle %lu, the model is not deterministic", run_cycle());
        break;
      }
      continue;
    }
    const Flip &flip = flips[next++];
    while (int(running.size()) >= settings_.jobs) reap(true);
    fflush(stdout);
    pid_t pid = fork();
    if (pid == 0) {
      quiet = true;
      alarm(unsigned(settings_.wall));
      seen_ = Observation();
      seen_.flipped = true;
      seen_.flip_cycle = run_cycle();
      std::string line;
      if (!apply_flip(flip)) {
        line = "error\t-\t-\tthe flipped bit did not hold, so it is not a flop in the model";
      } else {
        follow(flip, golden, limit);
        line = classify(flip, golden);
      }
      line = flip.id + "\t" + std::to_string(flip.cycle) + "\t" + line + "\n";
      if (write(results, line.data(), line.size()) != ssize_t(line.size())) _exit(3);
      _exit(0);
    }
    if (pid < 0) {
      fail("campaign: fork failed");
      break;
    }
    running[pid] = &flip;
  }
  while (!running.empty()) reap(true);
  close(results);
  return failure_count() ? 1 : 0;
}

// Directed recovery run: flip x31 of one core. At the tap point the main core's divergent cycle lies
// five cycles before the tap of the undo high-water checkpoint, so a main/checker alarm comes one cycle
// before it with every undo entry in use. At the quiet point the flip falls in the middle of the
// longest stretch without a DTCM store, so no store of the main core is in flight at the alarm.
int Bench::run_recovery(const GoldenRun &golden) {
  uint64_t tap = 0;
  size_t stores_before = 0;
  uint64_t previous = 0;
  for (uint64_t candidate : golden.taps) {
    size_t count = size_t(std::count_if(golden.stores.begin(), golden.stores.end(),
                                        [&](uint64_t cycle) { return cycle > previous && cycle < candidate; }));
    if (count >= settings_.undo_fill) {
      tap = candidate;
      stores_before = count;
      break;
    }
    previous = candidate;
  }
  printf("recovery: %zu state taps in the fault-free run\n", golden.taps.size());

  Flip target;
  target.core = settings_.flip_core;
  bool at_tap = settings_.flip_point == "tap";
  if (at_tap) {
    if (!tap) {
      fail("recovery: no checkpoint tap follows %u or more DTCM stores, so the undo log never fills",
           settings_.undo_fill);
      return 1;
    }
    printf("recovery: tap at cycle %lu after %zu DTCM stores since the previous tap at %lu\n", tap, stores_before,
           previous);
    // the checker runs the same program cycle two cycles after the main core, the third core four
    target.cycle = tap - settings_.flip_advance + 2 * uint64_t(target.core);
  } else {
    uint64_t start = 0, length = 0, last = 0;
    std::vector<uint64_t> bounds = golden.stores;
    bounds.push_back(golden.end_cycle);
    for (uint64_t cycle : bounds) {
      if (cycle > last && cycle - last > length) {
        start = last;
        length = cycle - last;
      }
      last = cycle;
    }
    printf("recovery: longest stretch without a DTCM store from cycle %lu, %lu cycles\n", start, length);
    target.cycle = start + length / 2;
  }

  auto gpr = std::find_if(flops_.begin(), flops_.end(), [&](const Flop &flop) {
    return flop.core == target.core && flop.signal.find("regfile") != std::string::npos &&
           flop.signal.find("[31]") != std::string::npos;
  });
  if (gpr == flops_.end()) {
    fail("recovery: no register file word of x31 of the %s core in the flop list", core_name(target.core));
    return 1;
  }
  target.flop = size_t(gpr - flops_.begin());
  target.signal = gpr->signal;
  target.bit = 0;
  while (run_cycle() < target.cycle) tick();
  seen_ = Observation();
  seen_.flipped = true;
  seen_.flip_cycle = run_cycle();
  if (!apply_flip(target)) {
    fail("recovery: flip of %s did not hold", target.signal.c_str());
    return 1;
  }
  follow(target, golden, golden.end_cycle + 50000);
  std::string outcome = classify(target, golden);
  uint32_t status = apb_read(CW_APB_REGS_BASE + CW_REG_FAULT_STATUS);
  uint32_t recovery = apb_read(CW_APB_REGS_BASE + CW_REG_LAST_RECOVERY);
  uint32_t rollbacks = apb_read(CW_APB_REGS_BASE + CW_REG_ROLLBACK_COUNT);
  size_t entries = size_t(std::count_if(golden.stores.begin(), golden.stores.end(), [&](uint64_t cycle) {
    return cycle > previous && cycle < seen_.start_cycle;
  }));
  uint64_t seen_time = seen_.retired_after_alarm ? seen_.first_retire_after_alarm - seen_.start_cycle : 0;
  printf("recovery: flip %s core %s bit 0 at cycle %lu, %s alarm at %lu, first retirement after it at %lu\n",
         core_name(target.core), target.signal.c_str(), target.cycle,
         seen_.third_alarm && seen_.start_cycle == seen_.third_alarm_cycle ? "third-core" : "main/checker",
         seen_.start_cycle, seen_.first_retire_after_alarm);
  printf("recovery: outcome %s\n", outcome.c_str());
  printf("recovery: DTCM stores since the target checkpoint at the alarm %zu, FAULT_STATUS 0x%08x, ROLLBACK_COUNT %u\n",
         entries, status, rollbacks);
  uint32_t forward = 0, counts[3] = {0, 0, 0};
  if (cores_ == 3) {
    forward = apb_read(CW_APB_REGS_BASE + CW_REG_FORWARD_STATUS);
    for (int core = 0; core < 3; core++)
      counts[core] = apb_read(CW_APB_REGS_BASE + CW_REG_FORWARD_COUNT_MAIN + 4 * uint32_t(core));
    printf("recovery: FORWARD_STATUS 0x%08x, FORWARD_COUNT main %u checker %u third %u\n", forward, counts[0],
           counts[1], counts[2]);
  }
  printf("recovery: LAST_RECOVERY %u cycles, alarm to first retirement %lu cycles\n", recovery, seen_time);

  if (!seen_.started) fail("recovery: the flip raised no alarm");
  if (seen_.safe) fail("recovery: the island entered the safe state");
  if (settings_.expect == "forward") {
    int minority = int((forward & CW_FORWARD_MINORITY_MASK) >> CW_FORWARD_MINORITY_SHIFT);
    if (!(status & CW_FAULT_FORWARD_MASK) || rollbacks || (status & CW_FAULT_RECOVERED_MASK))
      fail("recovery: no forward recovery, or a rollback");
    if (minority != target.core || counts[target.core] != 1)
      fail("recovery: FORWARD_STATUS.MINORITY %d and FORWARD_COUNT %u, expected the %s core once", minority,
           counts[target.core], core_name(target.core));
    if (outcome.compare(0, 7, "forward") != 0) fail("recovery: the run did not end recovered forward");
  } else {
    if (rollbacks != 1 || !(status & CW_FAULT_RECOVERED_MASK)) fail("recovery: no completed rollback");
    if (outcome.compare(0, 10, "rolledback") != 0) fail("recovery: the run did not end rolled back");
  }
  // LAST_RECOVERY leaves out a device wait of the first instruction, so it can only be lower
  if (seen_.retired_after_alarm && (recovery == 0 || recovery > seen_time))
    fail("recovery: LAST_RECOVERY exceeds the alarm-to-retirement count seen at the retire port");
  if (!seen_.retired_after_alarm) fail("recovery: no retirement after the alarm");
  if (at_tap && entries < settings_.undo_fill)
    fail("recovery: only %zu DTCM stores since the target at the alarm", entries);
  return failure_count() ? 1 : 0;
}

}  // namespace

int main(int argc, char **argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->assertOn(false);

  Settings settings;
  Options &options = settings.options;
  std::string value;
  if (plusarg(argc, argv, "elf", value)) options.elf = value;
  if (plusarg(argc, argv, "seed", value)) options.seed = parse_number(value);
  if (plusarg(argc, argv, "timeout", value)) options.timeout = parse_number(value);
  if (plusarg(argc, argv, "lat", value)) {
    options.lat_min = int(parse_number(value));
    size_t colon = value.find(':');
    options.lat_max = colon == std::string::npos ? options.lat_min : int(parse_number(value.substr(colon + 1)));
  }
  if (plusarg(argc, argv, "ready", value)) options.ready_pct = int(parse_number(value));
  if (plusarg(argc, argv, "slow", value)) options.slow_latency = int(parse_number(value));
  if (plusarg(argc, argv, "irq_ext", value)) options.irq_ext = value;
  if (plusarg(argc, argv, "irq_soft", value)) options.irq_soft = value;
  if (plusarg(argc, argv, "debug_req", value)) options.debug_req = value;
  if (plusarg(argc, argv, "mtime_step", value)) options.mtime_step = parse_number(value);
  if (plusarg(argc, argv, "mtime_div", value)) options.mtime_div = parse_number(value) ? parse_number(value) : 1;
  if (plusarg(argc, argv, "apb", value)) options.apb_setup = value;
  if (plusarg(argc, argv, "ckpt_interval", value)) options.ckpt_interval = uint32_t(parse_number(value));
  if (plusarg(argc, argv, "mode", value)) settings.mode = value;
  if (plusarg(argc, argv, "flops", value)) settings.flops = value;
  if (plusarg(argc, argv, "island", value)) settings.island = value;
  if (plusarg(argc, argv, "plan", value)) settings.plan = value;
  if (plusarg(argc, argv, "results", value)) settings.results = value;
  if (plusarg(argc, argv, "golden", value)) settings.golden_file = value;
  if (plusarg(argc, argv, "jobs", value)) settings.jobs = std::max(1, int(parse_number(value)));
  if (plusarg(argc, argv, "wall", value)) settings.wall = parse_number(value);
  if (plusarg(argc, argv, "undo_fill", value)) settings.undo_fill = uint32_t(parse_number(value));
  if (plusarg(argc, argv, "drain", value)) settings.drain = parse_number(value);
  if (plusarg(argc, argv, "flip_advance", value)) settings.flip_advance = parse_number(value);
  if (plusarg(argc, argv, "triple", value)) settings.triple = true;
  if (plusarg(argc, argv, "boot_reset", value)) settings.boot_reset = true;
  if (plusarg(argc, argv, "flip_core", value)) settings.flip_core = core_index(value);
  if (plusarg(argc, argv, "flip_point", value)) settings.flip_point = value;
  if (plusarg(argc, argv, "expect", value)) settings.expect = value;
  if (options.elf.empty() || settings.flops.empty() || settings.island.empty() || settings.golden_file.empty()) {
    fprintf(stderr, "usage: Vcw_dcls_top +elf= +flops= +island= +golden= [+mode=campaign|golden|recovery] ...\n");
    return 2;
  }

  Bench bench(settings, context.get());
  if (!bench.setup()) return 1;
  if (settings.mode == "list") return 0;
  if (!bench.boot()) return 1;

  // the fault-free run goes in a child, so that this process can replay it up to each flip
  fflush(stdout);
  pid_t pid = fork();
  if (pid == 0) {
    GoldenRun golden;
    bool ok = bench.run_golden(golden) && save_golden(settings.golden_file, golden);
    fflush(stdout);
    _exit(ok ? 0 : 1);
  }
  int status = 0;
  waitpid(pid, &status, 0);
  GoldenRun golden;
  if (!WIFEXITED(status) || WEXITSTATUS(status) != 0 || !load_golden(settings.golden_file, golden)) {
    printf("FAIL golden: the fault-free run failed\n");
    return 1;
  }
  printf("golden: end store retired %lu cycles after RUN, %lu instructions, FAULT_STATUS 0x%08x\n", golden.end_cycle,
         golden.retired, golden.fault_status);
  printf("golden: CKPT_COUNT %u CKPT_HOLD %u RUN_CYCLES %u\n", golden.ckpt_count, golden.ckpt_hold,
         golden.run_cycles);
  printf("golden: %lu device accesses, %lu cycles from presentation to retirement\n", golden.device_accesses,
         golden.device_cycles);
  if (settings.mode == "golden") return 0;

  if (settings.mode == "recovery") {
    int result = bench.run_recovery(golden);
    printf("%s\n", result ? "RECOVERY FAILED" : "RECOVERY PASSED");
    return result;
  }

  std::vector<Flip> flips;
  std::ifstream plan(settings.plan);
  if (!plan) {
    printf("FAIL cannot read the plan %s\n", settings.plan.c_str());
    return 1;
  }
  for (std::string line; std::getline(plan, line);) {
    if (line.empty() || line[0] == '#') continue;
    std::stringstream fields(line);
    Flip flip;
    std::string core;
    fields >> flip.id >> core >> flip.signal >> flip.bit >> flip.position;
    flip.core = core == "dtcm" ? -1 : core_index(core);
    flips.push_back(flip);
  }
  return bench.run_campaign(golden, flips);
}
