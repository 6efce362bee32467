#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <regex>
#include <set>
#include <string>
#include <vector>

#include "tb.h"

// testbench fail and note, declared in the shared header
namespace {
int g_failures = 0;
}

void fail(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  if (g_failures < 30) {
    std::printf("FAIL ");
    std::vprintf(fmt, args);
    std::printf("\n");
  }
  va_end(args);
  ++g_failures;
}

void note(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

int failure_count() { return g_failures; }

namespace {

constexpr int kHarts = 2;
constexpr uint32_t kHalf = 0x8000u;

constexpr uint32_t kRegLock = 0x008;
constexpr uint32_t kRegMode = 0x014;
constexpr uint32_t kRegBootAddr1 = 0x01C;
constexpr uint32_t kRegScrubInterval = 0x02C;
constexpr uint32_t kLockKey1 = 0x4C4F434Bu;
constexpr uint32_t kLockKey2 = 0xB3B0BCB4u;

constexpr int kStatusRun = 1;
constexpr int kStatusSplit = 2;
constexpr int kStatusLocked = 7;
constexpr int kSelftestBootDone = 0;
constexpr int kSelftestFail = 1;
constexpr int kSelftestPeriodic = 3;

// testbench devices
constexpr uint32_t kMsipBase = 0x02000000u;
constexpr uint32_t kSplitRamBase = 0x60000000u;
constexpr uint32_t kSplitRamBytes = 0x30000u;
constexpr uint32_t kSharedAddr = 0x60020000u;
constexpr int kMsipMinLatency = 3;

uint64_t size_mask(int size) { return size >= 3 ? ~0ull : ((1ull << (8 << size)) - 1); }

struct Settings {
  std::string elf[kHarts];
  std::string spike_log[kHarts];
  std::string out_dir = ".";
  uint64_t seed = 1;
  uint64_t timeout = 3000000;
  int ready_pct = 60;
  int lat_max = 8;
  uint64_t reset_at = 0;
  bool lock = false;
  int contend_rounds = 0;
};

// one transaction in the slave, answered in order within its id
struct Beat {
  int id;
  bool write;
  uint32_t addr;
  uint64_t data;
  int resp;
  uint64_t due;
};

// axi slave with two ids, random ready, random latency and responses of the two ids in either order
class Slave {
 public:
  Slave(Vcw_dcls_top *top, const Settings &settings)
      : top_(top), settings_(settings), random_(settings.seed * 7919 + 3), ram_(kSplitRamBytes, 0) {}

  void drive() {
    top_->axi_awready = awready_;
    top_->axi_wready = wready_;
    top_->axi_arready = arready_;
    top_->axi_bvalid = b_index_ >= 0;
    top_->axi_bid = b_index_ >= 0 ? beats_[b_index_].id : 0;
    top_->axi_bresp = b_index_ >= 0 ? beats_[b_index_].resp : 0;
    top_->axi_rvalid = r_index_ >= 0;
    top_->axi_rid = r_index_ >= 0 ? beats_[r_index_].id : 0;
    top_->axi_rresp = r_index_ >= 0 ? beats_[r_index_].resp : 0;
    top_->axi_rdata = r_index_ >= 0 ? beats_[r_index_].data : 0;
    top_->axi_rlast = r_index_ >= 0;
    top_->irq_soft = uint8_t(msip_[0] | (msip_[1] << 1));
  }

  // the interconnect is reset with the island
  void reset() {
    msip_[0] = msip_[1] = 0;
    beats_.clear();
    aw_.clear();
    w_.clear();
    b_index_ = r_index_ = -1;
    awready_ = wready_ = arready_ = false;
    for (int h = 0; h < kHarts; h++) open_[h] = 0;
  }

  void sample(uint64_t cycle, bool functional_reset) {
    Vcw_dcls_top *t = top_;
    if (functional_reset) {
      if (t->axi_awvalid || t->axi_wvalid || t->axi_arvalid || t->axi_bready || t->axi_rready)
        fail("axi: valid or ready during the functional reset at cycle %lu", cycle);
      reset();
      return;
    }

    // responses of this edge
    if (b_index_ >= 0 && t->axi_bready) retire(b_index_);
    if (r_index_ >= 0 && t->axi_rready) retire(r_index_ > b_index_ && b_index_ >= 0 && t->axi_bready ? r_index_ - 1
                                                                                                       : r_index_);

    // requests of this edge
    if (t->axi_awvalid && awready_) {
      if (t->axi_awid > 1) fail("axi: awid %u", t->axi_awid);
      aw_.push_back({int(t->axi_awid), true, t->axi_awaddr, uint64_t(t->axi_awsize), 0, 0});
    }
    if (t->axi_wvalid && wready_) w_.push_back({0, true, 0, t->axi_wdata, int(t->axi_wstrb), 0});
    while (!aw_.empty() && !w_.empty()) {
      Beat request = aw_.front();
      aw_.pop_front();
      uint64_t lanes = w_.front().data;
      int strobe = w_.front().resp;
      w_.pop_front();
      int size = int(request.data);
      uint64_t value = (lanes >> (8 * (request.addr & 7))) & size_mask(size);
      int resp = write(request.id, request.addr, size, lanes, strobe, value, cycle);
      int latency = int(random_() % (settings_.lat_max + 1));
      if ((request.addr & ~0xFu) == kMsipBase) latency += kMsipMinLatency;
      open(request.id, cycle);
      beats_.push_back({request.id, true, request.addr, 0, resp, cycle + 1 + latency});
    }
    if (t->axi_arvalid && arready_) {
      if (t->axi_arid > 1) fail("axi: arid %u", t->axi_arid);
      int resp = 0;
      uint64_t word = read(t->axi_araddr, resp);
      open(int(t->axi_arid), cycle);
      beats_.push_back({int(t->axi_arid), false, t->axi_araddr, word, resp,
                        cycle + 1 + random_() % (settings_.lat_max + 1)});
    }

    // next beats: the oldest due beat of a randomly chosen id on each channel
    b_index_ = pick(true, cycle);
    r_index_ = pick(false, cycle);
    awready_ = int(random_() % 100) < settings_.ready_pct;
    wready_ = int(random_() % 100) < settings_.ready_pct;
    arready_ = int(random_() % 100) < settings_.ready_pct;
  }

  bool ended(int hart) const { return end_seen_[hart]; }
  uint64_t end_code(int hart) const { return end_code_[hart]; }
  void clear_end() {
    for (int h = 0; h < kHarts; h++) end_seen_[h] = false;
  }
  const std::vector<std::pair<int, uint64_t>> &shared_writes() const { return shared_; }
  void clear_shared() { shared_.clear(); }
  void clear_memory() { std::fill(ram_.begin(), ram_.end(), 0); }
  uint64_t both_open_cycles = 0;
  uint64_t out_of_order = 0;

 private:
  void open(int id, uint64_t cycle) {
    // every core has one transaction outstanding at most
    if (open_[id]) fail("axi: second transaction of id %d at cycle %lu", id, cycle);
    open_[id]++;
    if (open_[0] && open_[1]) both_open_cycles++;
  }

  void retire(int index) {
    open_[beats_[index].id]--;
    for (int i = 0; i < index; i++)
      if (beats_[i].id != beats_[index].id) {
        out_of_order++;
        break;
      }
    beats_.erase(beats_.begin() + index);
  }

  int pick(bool write, uint64_t cycle) {
    int choice = -1;
    int first_id = int(random_() & 1);
    for (int round = 0; round < 2 && choice < 0; round++) {
      int id = round ? 1 - first_id : first_id;
      for (size_t i = 0; i < beats_.size(); i++) {
        if (beats_[i].id != id || beats_[i].write != write) continue;
        if (beats_[i].due <= cycle) choice = int(i);
        break;
      }
    }
    return choice;
  }

  uint64_t read(uint32_t addr, int &resp) {
    uint32_t aligned = addr & ~7u;
    uint64_t word = 0;
    resp = 0;
    if (addr >= kSplitRamBase && addr < kSplitRamBase + kSplitRamBytes) {
      for (int i = 0; i < 8; i++) word |= uint64_t(ram_[aligned - kSplitRamBase + i]) << (8 * i);
    } else if (aligned == kMsipBase) {
      word = uint64_t(msip_[0]) | (uint64_t(msip_[1]) << 32);
    } else if ((addr & ~0xFFFu) != kEndAddr) {
      resp = 3;
    }
    return word;
  }

  int write(int id, uint32_t addr, int size, uint64_t lanes, int strobe, uint64_t value, uint64_t cycle) {
    uint32_t aligned = addr & ~7u;
    if (addr >= kSplitRamBase && addr < kSplitRamBase + kSplitRamBytes) {
      for (int i = 0; i < 8; i++)
        if (strobe & (1 << i)) ram_[aligned - kSplitRamBase + i] = uint8_t(lanes >> (8 * i));
      if (addr == kSharedAddr) shared_.push_back({id, value});
      return 0;
    }
    if ((addr & ~7u) == kMsipBase && size == 2) {
      msip_[(addr >> 2) & 1] = value & 1;
      return 0;
    }
    if (aligned == kEndAddr) {
      if (!end_seen_[id]) {
        end_seen_[id] = true;
        end_code_[id] = value;
        note("hart %d: end code 0x%lx at cycle %lu", id, value, cycle);
      }
      return 0;
    }
    return 3;
  }

  Vcw_dcls_top *top_;
  const Settings &settings_;
  std::mt19937_64 random_;
  std::vector<uint8_t> ram_;
  std::deque<Beat> beats_;
  std::deque<Beat> aw_, w_;
  int b_index_ = -1, r_index_ = -1;
  bool awready_ = false, wready_ = false, arready_ = false;
  int open_[kHarts] = {0, 0};
  int msip_[kHarts] = {0, 0};
  bool end_seen_[kHarts] = {false, false};
  uint64_t end_code_[kHarts] = {0, 0};
  std::vector<std::pair<int, uint64_t>> shared_;
};

// apb master, one transfer at a time, each setup cycle at the earliest in the cycle it is posted for
class Apb {
 public:
  explicit Apb(Vcw_dcls_top *top) : top_(top) {}

  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t rdata = 0;
    bool slverr = false;
    bool done = false;
    uint64_t setup_cycle = 0;
  };

  std::shared_ptr<Op> post(bool write, uint32_t addr, uint32_t data) {
    auto op = std::make_shared<Op>();
    op->write = write;
    op->addr = addr;
    op->data = data;
    queue_.push_back(op);
    return op;
  }

  bool idle() const { return !current_ && queue_.empty(); }

  void drive(uint64_t cycle) {
    if (!current_ && !queue_.empty()) {
      current_ = queue_.front();
      queue_.pop_front();
      access_ = false;
      current_->setup_cycle = cycle;
    }
    top_->apb_psel = current_ != nullptr;
    top_->apb_penable = current_ && access_;
    top_->apb_pwrite = current_ && current_->write;
    top_->apb_paddr = current_ ? current_->addr : 0;
    top_->apb_pwdata = current_ && current_->write ? current_->data : 0;
    top_->apb_pstrb = current_ && current_->write ? 0xF : 0;
    top_->apb_pprot = 0;
  }

  void sample() {
    if (!current_) return;
    if (!access_) {
      access_ = true;
      return;
    }
    if (!top_->apb_pready) return;
    current_->rdata = top_->apb_prdata;
    current_->slverr = top_->apb_pslverr;
    current_->done = true;
    current_.reset();
  }

  // a functional reset does not touch the apb slave's power-on side, so a transfer simply goes on

 private:
  Vcw_dcls_top *top_;
  std::deque<std::shared_ptr<Op>> queue_;
  std::shared_ptr<Op> current_;
  bool access_ = false;
};

// vpi handles of one retire port
struct RetirePort {
  vpiHandle valid = nullptr, pc = nullptr, insn = nullptr, rd = nullptr, rd_we = nullptr, rd_data = nullptr,
            trap_kind = nullptr, trap_cause = nullptr, trap_tval = nullptr;
};

uint64_t vpi_read(vpiHandle handle) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  int width = vpi_get(vpiSize, handle);
  uint64_t result = value.value.vector[0].aval;
  if (width > 32) result |= uint64_t(value.value.vector[1].aval) << 32;
  if (width < 64) result &= (1ull << width) - 1;
  return result;
}

std::string vpi_text(vpiHandle handle, int property) {
  const char *value = vpi_get_str(property, handle);
  return value ? value : "";
}

// every instance of a module, found by walking the hierarchy
void find_instances(vpiHandle module, const std::string &def, std::vector<std::string> &found) {
  vpiHandle children = vpi_iterate(vpiModule, module);
  if (!children) return;
  while (vpiHandle child = vpi_scan(children)) {
    if (vpi_text(child, vpiDefName) == def)
      found.push_back(vpi_text(child, vpiFullName));
    else
      find_instances(child, def, found);
  }
}

// full names come without the root scope that the lookup needs
vpiHandle net(const std::string &scope, const std::string &leaf) {
  std::string name = scope + "." + leaf;
  vpiHandle handle = vpi_handle_by_name(const_cast<char *>(name.c_str()), nullptr);
  if (!handle) {
    std::string rooted = "TOP." + name;
    handle = vpi_handle_by_name(const_cast<char *>(rooted.c_str()), nullptr);
  }
  if (!handle) fail("vpi: %s not found", name.c_str());
  return handle;
}

// spike --log-commits: retirements, exceptions and interrupts up to the end store
std::vector<std::string> spike_trace(const std::string &path, uint64_t start_pc, uint64_t end_pc) {
  static const std::map<std::string, int> kCauses = {
      {"trap_instruction_address_misaligned", 0}, {"trap_instruction_access_fault", 1}, {"trap_illegal_instruction", 2},
      {"trap_breakpoint", 3}, {"trap_load_address_misaligned", 4}, {"trap_load_access_fault", 5},
      {"trap_store_address_misaligned", 6}, {"trap_store_access_fault", 7}, {"trap_user_ecall", 8},
      {"trap_machine_ecall", 11}};
  std::regex commit(R"(^core\s+\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$)");
  std::regex exception(R"(^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)$)");
  std::regex interrupt(R"(^core\s+\d+: exception interrupt #(\d+), epc 0x([0-9a-f]+)$)");
  std::regex tval(R"(^core\s+\d+:\s+tval 0x([0-9a-f]+)$)");
  std::regex reg(R"((?:^|\s)x(\d{1,2})\s+0x([0-9a-f]+))");
  std::vector<std::string> trace;
  std::ifstream in(path);
  if (!in) {
    fail("spike log %s not readable", path.c_str());
    return trace;
  }
  bool started = false;
  std::string line;
  char text[96];
  std::smatch match;
  bool ended = false;
  while (std::getline(in, line) && !ended) {
    if (std::regex_match(line, match, interrupt)) {
      if (!started) continue;
      snprintf(text, sizeof text, "%016lx interrupt %s", std::stoull(match[2], nullptr, 16), match[1].str().c_str());
      trace.push_back(text);
    } else if (std::regex_match(line, match, exception)) {
      if (!started) continue;
      auto cause = kCauses.find(match[1]);
      if (cause == kCauses.end()) {
        fail("unknown spike exception %s", match[1].str().c_str());
        continue;
      }
      uint64_t pc = std::stoull(match[2], nullptr, 16);
      uint64_t value = 0;
      if (std::getline(in, line) && std::regex_match(line, match, tval)) value = std::stoull(match[1], nullptr, 16);
      snprintf(text, sizeof text, "%016lx exception %d %016lx", pc, cause->second, value);
      trace.push_back(text);
    } else if (std::regex_match(line, match, commit)) {
      uint64_t pc = std::stoull(match[1], nullptr, 16);
      if (!started && pc != start_pc) continue;
      started = true;
      uint32_t insn = uint32_t(std::stoul(match[2], nullptr, 16));
      std::string rest = match[3];
      std::smatch field;
      if (std::regex_search(rest, field, reg) && std::stoi(field[1]) != 0)
        snprintf(text, sizeof text, "%016lx %08x x%s %016lx", pc, insn, field[1].str().c_str(),
                 std::stoull(field[2], nullptr, 16));
      else
        snprintf(text, sizeof text, "%016lx %08x", pc, insn);
      trace.push_back(text);
      if (pc == end_pc) ended = true;
    }
  }
  if (!ended) fail("spike log %s never reaches the end store", path.c_str());
  return trace;
}

class Bench {
 public:
  Bench(const Settings &settings, VerilatedContext *context)
      : settings_(settings), context_(context), top_(new Vcw_dcls_top(context)), slave_(top_.get(), settings),
        apb_(top_.get()) {
    for (int h = 0; h < kHarts; h++) {
      if (!elf_[h].load(settings.elf[h])) fail("cannot load %s", settings.elf[h].c_str());
      end_pc_[h] = elf_[h].symbols.count("cw_end_store") ? elf_[h].symbols["cw_end_store"] : 0;
    }
    // the resets fall after the first evaluation, so every flop sees an edge
    top_->clk = 0;
    top_->por_n = 1;
    top_->rst_n = 1;
    top_->irq_ext = 0;
    top_->irq_timer = 0;
    top_->irq_soft = 0;
    top_->debug_req = 0;
    top_->mtime = 0;
    top_->eval();
    discover();
  }

  ~Bench() { top_->final(); }

  int run();

 private:
  void discover();
  void tick();
  void sample_retire();
  void check_register_arbiter();
  uint32_t apb_read(uint32_t addr, bool *slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data);
  void wait_apb();
  void power_on();
  void functional_reset(uint64_t length);
  void load_programs();
  void start(bool expect_split);
  bool run_to_end(uint64_t reset_at);
  void compare_with_spike();
  void check_status_after_run();
  void check_contention();
  void check_lock();

  const Settings &settings_;
  VerilatedContext *context_;
  std::unique_ptr<Vcw_dcls_top> top_;
  Slave slave_;
  Apb apb_;
  ElfImage elf_[kHarts];
  uint64_t end_pc_[kHarts] = {0, 0};
  RetirePort retire_[kHarts];
  vpiHandle func_rst_n_ = nullptr;
  vpiHandle regs_[5] = {};
  uint64_t cycle_ = 0;
  uint64_t run_cycle_ = 0;
  bool functional_reset_ = true;
  bool release_edge_ = false;
  std::vector<std::string> trace_[kHarts];
  bool trace_done_[kHarts] = {false, false};
  // core 0 wins the first meeting after every functional reset
  int register_last_winner_ = 1;
  uint64_t register_conflicts_ = 0;
  uint64_t register_requests_[kHarts] = {0, 0};
};

void Bench::discover() {
  std::vector<std::string> cores, regs;
  vpiHandle roots = vpi_iterate(vpiModule, nullptr);
  while (vpiHandle root = vpi_scan(roots)) {
    find_instances(root, "cw_core", cores);
    find_instances(root, "cw_regs", regs);
    if (vpi_text(root, vpiDefName) == "cw_dcls_top") func_rst_n_ = net(vpi_text(root, vpiFullName), "func_rst_n");
  }
  if (cores.size() != 2 || regs.size() != 1) {
    fail("vpi: %zu cores and %zu register blocks", cores.size(), regs.size());
    return;
  }
  // the checker core runs as hart 1 in split mode
  if (cores[0].find("check") != std::string::npos) std::swap(cores[0], cores[1]);
  for (int h = 0; h < kHarts; h++) {
    RetirePort &port = retire_[h];
    port.valid = net(cores[h], "ret_valid");
    port.pc = net(cores[h], "ret_pc");
    port.insn = net(cores[h], "ret_insn");
    port.rd = net(cores[h], "ret_rd");
    port.rd_we = net(cores[h], "ret_rd_we");
    port.rd_data = net(cores[h], "ret_rd_data");
    port.trap_kind = net(cores[h], "ret_trap_kind");
    port.trap_cause = net(cores[h], "ret_trap_cause");
    port.trap_tval = net(cores[h], "ret_trap_tval");
    note("hart %d observed at %s", h, cores[h].c_str());
  }
  static const char *kRegPorts[] = {"apb_reg_valid", "reg0_req_valid", "reg0_req_ready", "reg1_req_valid",
                                    "reg1_req_ready"};
  for (int i = 0; i < 5; i++) regs_[i] = net(regs[0], kRegPorts[i]);
}

void Bench::tick() {
  apb_.drive(cycle_);
  slave_.drive();
  top_->mtime = cycle_ / 4;
  top_->clk = 0;
  top_->eval();

  // everything seen here is what the rising edge takes
  apb_.sample();
  slave_.sample(cycle_, functional_reset_);
  if (!functional_reset_) {
    sample_retire();
    check_register_arbiter();
  }

  top_->clk = 1;
  top_->eval();
  if (context_->gotError()) {
    fail("assertion failed at cycle %lu", cycle_);
    context_->gotError(false);
  }
  bool in_reset = func_rst_n_ ? vpi_read(func_rst_n_) == 0 : !top_->rst_n;
  if (in_reset) register_last_winner_ = 1;
  release_edge_ = functional_reset_ && !in_reset;
  functional_reset_ = in_reset;
  context_->timeInc(1);
  cycle_++;
  run_cycle_++;
}

void Bench::sample_retire() {
  for (int h = 0; h < kHarts; h++) {
    const RetirePort &port = retire_[h];
    if (trace_done_[h] || !port.valid || !vpi_read(port.valid)) continue;
    uint64_t pc = vpi_read(port.pc);
    uint32_t insn = uint32_t(vpi_read(port.insn));
    insn = (insn & 3) == 3 ? insn : (insn & 0xFFFF);
    int kind = int(vpi_read(port.trap_kind));
    char text[96];
    if (kind == 1) {
      snprintf(text, sizeof text, "%016lx exception %lu %016lx", pc, vpi_read(port.trap_cause), vpi_read(port.trap_tval));
    } else if (kind == 2) {
      snprintf(text, sizeof text, "%016lx interrupt %lu", pc, vpi_read(port.trap_cause));
    } else if (kind == 3) {
      snprintf(text, sizeof text, "%016lx debug %lu", pc, vpi_read(port.trap_cause));
    } else {
      int rd = vpi_read(port.rd_we) ? int(vpi_read(port.rd)) : 0;
      if (rd)
        snprintf(text, sizeof text, "%016lx %08x x%d %016lx", pc, insn, rd, vpi_read(port.rd_data));
      else
        snprintf(text, sizeof text, "%016lx %08x", pc, insn);
    }
    trace_[h].push_back(text);
    if (kind == 0 && pc == end_pc_[h]) trace_done_[h] = true;
  }
}

// register accesses of the two cores alternate when they meet without an apb access
void Bench::check_register_arbiter() {
  if (!regs_[0]) return;
  bool apb = vpi_read(regs_[0]);
  bool valid0 = vpi_read(regs_[1]), ready0 = vpi_read(regs_[2]);
  bool valid1 = vpi_read(regs_[3]), ready1 = vpi_read(regs_[4]);
  if (apb && (ready0 || ready1)) fail("regs: a core access is served with an apb access at cycle %lu", cycle_);
  register_requests_[0] += valid0;
  register_requests_[1] += valid1;
  if (!valid0 || !valid1 || apb) return;
  register_conflicts_++;
  if (ready0 == ready1) {
    fail("regs: both cores waiting, grants %d and %d at cycle %lu", ready0, ready1, cycle_);
    return;
  }
  int winner = ready1 ? 1 : 0;
  if (winner == register_last_winner_) fail("regs: hart %d served twice in a row at cycle %lu", winner, cycle_);
  register_last_winner_ = winner;
}

void Bench::wait_apb() {
  uint64_t guard = 0;
  while (!apb_.idle() && guard++ < 100000) tick();
  if (!apb_.idle()) fail("apb: transfer never completed");
}

uint32_t Bench::apb_read(uint32_t addr, bool *slverr) {
  auto op = apb_.post(false, addr, 0);
  wait_apb();
  if (slverr) *slverr = op->slverr;
  return op->rdata;
}

bool Bench::apb_write(uint32_t addr, uint32_t data) {
  auto op = apb_.post(true, addr, data);
  wait_apb();
  return !op->slverr;
}

void Bench::power_on() {
  top_->por_n = 0;
  top_->rst_n = 0;
  slave_.reset();
  for (int i = 0; i < 5; i++) tick();
  top_->por_n = 1;
  top_->rst_n = 1;
  for (int i = 0; i < 2100; i++) tick();
  uint64_t guard = 0;
  while (!(apb_read(kApbRegs + kRegStatus) & (1u << kStatusInitDone)) && guard++ < 100) {
    for (int i = 0; i < 100; i++) tick();
  }
  if (!(apb_read(kApbRegs + kRegStatus) & (1u << kStatusInitDone))) fail("tcm initialization never completed");
}

// the apb read in the first cycle after the functional reset ends is served
void Bench::functional_reset(uint64_t length) {
  top_->rst_n = 0;
  for (uint64_t i = 0; i < length; i++) tick();
  top_->rst_n = 1;
  uint64_t guard = 0;
  while (!release_edge_ && guard++ < 20) tick();
  if (!release_edge_) {
    fail("functional reset never ended");
    return;
  }
  uint64_t first = cycle_;
  auto status = apb_.post(false, kApbRegs + kRegStatus, 0);
  wait_apb();
  if (status->setup_cycle != first) fail("apb setup in cycle %lu, not the first cycle %lu after the reset",
                                         status->setup_cycle, first);
  if (status->slverr) fail("STATUS read in the first cycle after the reset answered PSLVERR");
  uint32_t expected = (1u << kStatusInitDone) | (1u << kStatusSplit);
  if ((status->rdata & 0x3F) != expected)
    fail("STATUS 0x%08x in the first cycle after the reset, expected INIT_DONE and SPLIT only", status->rdata);
  note("functional reset: STATUS 0x%08x read in the first cycle after the reset", status->rdata);
}

// both images through the apb window, with each hart's bss and the device memory cleared as spike
// sees them
void Bench::load_programs() {
  slave_.clear_memory();
  for (int h = 0; h < kHarts; h++) {
    for (const auto &segment : elf_[h].segments) {
      uint64_t base = segment.first;
      const std::vector<uint8_t> &bytes = segment.second;
      for (size_t offset = 0; offset < bytes.size(); offset += 4) {
        uint32_t word = 0;
        for (size_t i = 0; i < 4 && offset + i < bytes.size(); i++) word |= uint32_t(bytes[offset + i]) << (8 * i);
        uint32_t addr = uint32_t(base + offset);
        uint32_t apb = (addr >= kDtcmBase ? kApbDtcm : kApbItcm) + (addr & (kTcmBytes - 1));
        apb_.post(true, apb, word);
      }
    }
    uint64_t begin = elf_[h].symbols["__bss_begin"], end = elf_[h].symbols["__bss_end"];
    for (uint64_t addr = begin; addr < end; addr += 4) apb_.post(true, kApbDtcm + (addr & (kTcmBytes - 1)), 0);
  }
  wait_apb();
}

void Bench::start(bool expect_split) {
  if (!apb_write(kApbRegs + kRegBootAddr1, uint32_t(elf_[1].entry))) fail("BOOT_ADDR1 write refused");
  if (!apb_write(kApbRegs + kRegMode, 1)) fail("MODE write refused in boot hold");
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  if (((status >> kStatusSplit) & 1) != expect_split) fail("STATUS.SPLIT %u before RUN", (status >> kStatusSplit) & 1);
  for (int h = 0; h < kHarts; h++) {
    trace_[h].clear();
    trace_done_[h] = false;
  }
  slave_.clear_end();
  slave_.clear_shared();
  if (!apb_write(kApbRegs + kRegCtrl, 1)) fail("RUN refused");
  run_cycle_ = 0;

  // MODE is refused once RUN is set
  bool slverr = false;
  auto refused = apb_.post(true, kApbRegs + kRegMode, 0);
  wait_apb();
  if (!refused->slverr) fail("MODE write accepted while RUN is set");
  uint32_t mode = apb_read(kApbRegs + kRegMode, &slverr);
  if (mode != 1 || slverr) fail("MODE reads 0x%x after the refused write", mode);
}

bool Bench::run_to_end(uint64_t reset_at) {
  while (run_cycle_ < settings_.timeout) {
    tick();
    if (reset_at && run_cycle_ == reset_at) return false;
    if (slave_.ended(0) && slave_.ended(1) && trace_done_[0] && trace_done_[1]) break;
  }
  for (int h = 0; h < kHarts; h++) {
    if (!slave_.ended(h)) fail("hart %d never reached its end store", h);
    else if (slave_.end_code(h) != 0) fail("hart %d ended with code 0x%lx", h, slave_.end_code(h));
  }
  return true;
}

void Bench::compare_with_spike() {
  for (int h = 0; h < kHarts; h++) {
    std::vector<std::string> reference = spike_trace(settings_.spike_log[h], elf_[h].entry, end_pc_[h]);
    std::string path = settings_.out_dir + "/rtl_trace" + std::to_string(h) + ".txt";
    FILE *out = fopen(path.c_str(), "w");
    for (const std::string &line : trace_[h]) fprintf(out, "%s\n", line.c_str());
    if (out) fclose(out);
    size_t limit = std::min(reference.size(), trace_[h].size());
    size_t index = 0;
    while (index < limit && reference[index] == trace_[h][index]) index++;
    if (index < limit)
      fail("hart %d retire %zu: rtl '%s' spike '%s'", h, index, trace_[h][index].c_str(), reference[index].c_str());
    else if (reference.size() != trace_[h].size())
      fail("hart %d retired %zu events, spike %zu", h, trace_[h].size(), reference.size());
    size_t interrupts = 0;
    for (const std::string &line : trace_[h])
      if (line.find("interrupt") != std::string::npos) interrupts++;
    note("hart %d: %zu retirements equal to spike, %zu interrupts", h, index, interrupts);
  }
}

// no alarm, no checkpoint and no periodic self-test in split mode
void Bench::check_status_after_run() {
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  if (!((status >> kStatusSplit) & 1) || !((status >> kStatusRun) & 1)) fail("STATUS 0x%08x while running split", status);
  if ((status >> kStatusRollback) & 3) fail("STATUS 0x%08x shows rollback or replay", status);
  uint32_t faults = apb_read(kApbRegs + kRegFaultStatus);
  if (faults) fail("FAULT_STATUS 0x%08x after a split run", faults);
  if (apb_read(kApbRegs + kRegAlarmCount)) fail("ALARM_COUNT not zero in split mode");
  if (apb_read(kApbRegs + kRegCkptCount)) fail("CKPT_COUNT not zero in split mode");
  uint32_t selftest = apb_read(kApbRegs + kRegSelftestStatus);
  if (!((selftest >> kSelftestBootDone) & 1) || ((selftest >> kSelftestFail) & 1) ||
      ((selftest >> kSelftestPeriodic) & 1))
    fail("SELFTEST_STATUS 0x%08x, expected the boot self-test done and no periodic self-test", selftest);
}

// both harts wrote one device address and one register, in an order the specification leaves free
void Bench::check_contention() {
  if (!settings_.contend_rounds) return;
  int next[kHarts] = {0, 0};
  int changes = 0, last = -1;
  for (const auto &write : slave_.shared_writes()) {
    int hart = write.first;
    uint64_t expected = (uint64_t(hart) << 32) | uint64_t(next[hart] % settings_.contend_rounds);
    if (write.second != expected) fail("shared write 0x%lx from id %d, expected 0x%lx", write.second, hart, expected);
    next[hart]++;
    if (last >= 0 && hart != last) changes++;
    last = hart;
  }
  for (int h = 0; h < kHarts; h++)
    if (next[h] == 0 || next[h] % settings_.contend_rounds) fail("hart %d made %d shared writes", h, next[h]);
  uint32_t scrub = apb_read(kApbRegs + kRegScrubInterval);
  uint32_t last0 = 0x100u + uint32_t(settings_.contend_rounds - 1), last1 = 0x200u + uint32_t(settings_.contend_rounds - 1);
  if (scrub != last0 && scrub != last1)
    fail("SCRUB_INTERVAL 0x%x is neither hart's last write (0x%x, 0x%x)", scrub, last0, last1);
  note("contention: %zu shared writes with %d changes of writer, %lu register conflicts in %lu and %lu register "
       "request cycles, %lu cycles with both ids open, %lu responses out of order",
       slave_.shared_writes().size(), changes, register_conflicts_, register_requests_[0], register_requests_[1],
       slave_.both_open_cycles, slave_.out_of_order);
  if (!register_conflicts_) fail("the two harts never met on the register block");
  if (!slave_.both_open_cycles) fail("the two ids were never open together");
}

// after a functional reset MODE takes writes until the lock, and none after it
void Bench::check_lock() {
  functional_reset(3);
  if (!apb_write(kApbRegs + kRegMode, 0)) fail("MODE write refused after a functional reset");
  if (apb_read(kApbRegs + kRegMode) != 0) fail("MODE did not take 0");
  if (!apb_write(kApbRegs + kRegMode, 1)) fail("MODE write refused after a functional reset");
  apb_write(kApbRegs + kRegLock, kLockKey1);
  apb_write(kApbRegs + kRegLock, kLockKey2);
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  if (!((status >> kStatusLocked) & 1)) fail("lock sequence did not lock, STATUS 0x%08x", status);
  bool slverr = false;
  auto refused = apb_.post(true, kApbRegs + kRegMode, 0);
  wait_apb();
  if (!refused->slverr) fail("MODE write accepted while locked");
  if (apb_read(kApbRegs + kRegMode, &slverr) != 1 || slverr) fail("MODE changed while locked");
  status = apb_read(kApbRegs + kRegStatus);
  if (!((status >> kStatusSplit) & 1)) fail("STATUS.SPLIT cleared while locked");
  note("lock: MODE refused after RUN and after the lock");
}

int Bench::run() {
  power_on();
  load_programs();
  start(true);
  if (settings_.reset_at) {
    // reset in mid-traffic, then the programs again from a fresh image
    if (run_to_end(settings_.reset_at)) fail("programs ended before the reset at cycle %lu", settings_.reset_at);
    note("functional reset at run cycle %lu", run_cycle_);
    functional_reset(4);
    load_programs();
    start(true);
  }
  run_to_end(0);
  compare_with_spike();
  check_status_after_run();
  check_contention();
  if (settings_.lock) check_lock();
  return failure_count();
}

}  // namespace

int main(int argc, char **argv) {
  Settings settings;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&](const char *key) -> const char * {
      size_t length = strlen(key);
      return arg.compare(0, length, key) == 0 ? arg.c_str() + length : nullptr;
    };
    if (const char *v = value("+elf0=")) settings.elf[0] = v;
    if (const char *v = value("+elf1=")) settings.elf[1] = v;
    if (const char *v = value("+spike0=")) settings.spike_log[0] = v;
    if (const char *v = value("+spike1=")) settings.spike_log[1] = v;
    if (const char *v = value("+out=")) settings.out_dir = v;
    if (const char *v = value("+seed=")) settings.seed = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+ready=")) settings.ready_pct = std::atoi(v);
    if (const char *v = value("+lat=")) settings.lat_max = std::atoi(v);
    if (const char *v = value("+reset_at=")) settings.reset_at = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+contend=")) settings.contend_rounds = std::atoi(v);
    if (const char *v = value("+timeout=")) settings.timeout = std::strtoull(v, nullptr, 0);
    if (arg == "+lock") settings.lock = true;
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  int failures;
  {
    Bench bench(settings, context.get());
    failures = bench.run();
  }
  std::printf("%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
