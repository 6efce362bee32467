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
#include "verilated_cov.h"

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
constexpr uint32_t kRegSelftestPeriod = 0x080;
constexpr uint32_t kLockKey1 = 0x4C4F434Bu;
constexpr uint32_t kLockKey2 = 0xB3B0BCB4u;

constexpr int kStatusRun = 1;
constexpr int kStatusSplit = 2;
constexpr int kStatusLocked = 7;
constexpr int kSelftestBootDone = 0;
constexpr int kSelftestFail = 1;
constexpr int kSelftestPeriodic = 3;
constexpr int kBuildPeriodicSelftest = 2;

// testbench devices
constexpr uint32_t kMsipBase = 0x02000000u;
constexpr uint32_t kMtimecmpBase = 0x02004000u;
constexpr uint32_t kLineBase = 0x02010000u;
constexpr uint32_t kExtLineOffset = 0x00;
constexpr uint32_t kTimerForceOffset = 0x08;
constexpr uint32_t kPeriodOffset = 0x10;
constexpr uint32_t kLinesOffset = 0x20;
constexpr uint32_t kSplitRamBase = 0x60000000u;
constexpr uint32_t kSplitRamBytes = 0x30000u;
constexpr uint32_t kSharedAddr = 0x60020000u;
constexpr int kMsipMinLatency = 3;

// bus timer tests
constexpr uint32_t kRegFaultIrqEn = 0x048;
constexpr uint32_t kRegBusErrAddr = 0x068;
constexpr uint32_t kTimerBase = 0x30000000u;
constexpr uint32_t kTimerBytes = 0x1000u;
constexpr uint32_t kTimerStride = 0x100u;
constexpr uint32_t kTimerResultOffset = 8;
constexpr uint64_t kTimerFaulted = 0xFA17EDull;

// held channel tests
constexpr uint32_t kStuckRelease = 0x5A5u;
constexpr uint32_t kStuckNextOffset = 0x10;
constexpr uint32_t kStuckNextResultOffset = 0x18;

// interrupt lines in their mip positions
constexpr uint32_t kSoftLine = 1u << 3;
constexpr uint32_t kTimerLine = 1u << 7;
constexpr uint32_t kExtLine = 1u << 11;
constexpr uint32_t kDebugLine = 1u << 16;
constexpr uint64_t kDebugWidth = 3;

// An interrupt or mip read must match its own hart's lines in one of the last cycles. The bound
// covers the input flops and the pipeline, and is far below the length of the one-sided stretches
// that the programs create, so a line that leaks to the other hart is still caught.
constexpr uint64_t kLineWindow = 16;
constexpr size_t kLineHistory = 32;

uint64_t size_mask(int size) { return size >= 3 ? ~0ull : ((1ull << (8 << size)) - 1); }

uint64_t timer_pattern(uint32_t addr) { return 0x0123456789ABCDEFull ^ (uint64_t(addr) << 24) ^ uint64_t(addr); }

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
  bool cosim = false;
  uint64_t timer_period[2] = {0, 0};
  std::string ext_raise[2];
  std::string debug_raise[2];
  bool expect_same = false;
  std::vector<std::string> phases = {"split"};
  int toggles = 0;
  int lock_phase = -1;
  uint64_t mode_write_at = 0;
  std::string lockstep_elf;
  std::string lockstep_spike_log;
  // scripted slave of the bus timer tests
  bool timed = false;
  uint32_t bus_timeout = 0;
  uint32_t fault_irq_en = 0;
  uint64_t hold = 0;
  int late = -1;
  // channel held from core 0's first valid for release cycles: ar, aw or w
  std::string stuck;
  uint64_t release = 0;
  // or that many cycles after core 1 presents its first access, if earlier
  uint64_t release_after = 0;
};

// raise cycles relative to the run bit, "first-last/step"
struct Raises {
  uint64_t first = 0, last = 0, step = 0;
  bool given = false;
  void parse(const std::string &text) {
    if (text.empty()) return;
    size_t dash = text.find('-'), slash = text.find('/');
    first = std::strtoull(text.c_str(), nullptr, 0);
    last = dash == std::string::npos ? first : std::strtoull(text.c_str() + dash + 1, nullptr, 0);
    step = slash == std::string::npos ? 0 : std::strtoull(text.c_str() + slash + 1, nullptr, 0);
    given = true;
  }
  bool hit(uint64_t cycle) const {
    if (!given || cycle < first || cycle > last) return false;
    return step ? (cycle - first) % step == 0 : cycle == first;
  }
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

// one access of the scripted slave, with its cycles on the bus
struct Timed {
  int id = 0;
  bool write = false;
  uint32_t addr = 0;
  int size = 0;
  uint64_t data = 0;
  int resp = 0;
  bool device = false;
  bool late = false;
  uint64_t rise = 0;
  uint64_t accepted = 0;
  uint64_t due = 0;
  uint64_t answered = 0;
  uint64_t handshake = 0;
  bool paired = false;
  bool done = false;
};

// a device access at a core's port, with the cycle of its response
struct Presented {
  uint64_t cycle = 0;
  uint32_t addr = 0;
  bool write = false;
  bool answered = false;
  uint64_t response = 0;
};

// a valid that has risen and waits for its handshake
struct Waiting {
  bool active = false;
  int id = 0;
  uint32_t addr = 0;
  uint64_t rise = 0;
};

// axi slave with two ids, random ready, random latency and responses of the two ids in either order
class Slave {
 public:
  Slave(Vcw_dcls_top *top, const Settings &settings)
      : top_(top), settings_(settings), random_(settings.seed * 7919 + 3), ram_(kSplitRamBytes, 0),
        timer_ram_(kTimerBytes, 0) {}

  void drive() {
    top_->axi_awready = awready_;
    top_->axi_wready = wready_;
    top_->axi_arready = arready_;
    if (settings_.timed) {
      drive_timed();
      return;
    }
    top_->axi_bvalid = b_index_ >= 0;
    top_->axi_bid = b_index_ >= 0 ? beats_[b_index_].id : 0;
    top_->axi_bresp = b_index_ >= 0 ? beats_[b_index_].resp : 0;
    top_->axi_rvalid = r_index_ >= 0;
    top_->axi_rid = r_index_ >= 0 ? beats_[r_index_].id : 0;
    top_->axi_rresp = r_index_ >= 0 ? beats_[r_index_].resp : 0;
    top_->axi_rdata = r_index_ >= 0 ? beats_[r_index_].data : 0;
    top_->axi_rlast = r_index_ >= 0;
    drive_lines();
  }

  void drive_lines() {
    for (int h = 0; h < kHarts; h++) lines_[h] = lines(h);
    top_->irq_soft = uint8_t((lines_[0] & kSoftLine ? 1 : 0) | (lines_[1] & kSoftLine ? 2 : 0));
    top_->irq_timer = uint8_t((lines_[0] & kTimerLine ? 1 : 0) | (lines_[1] & kTimerLine ? 2 : 0));
    top_->irq_ext = uint8_t((lines_[0] & kExtLine ? 1 : 0) | (lines_[1] & kExtLine ? 2 : 0));
  }

  // lines as driven in this cycle, in mip positions
  uint32_t lines(int hart) const {
    uint32_t value = msip_[hart] ? kSoftLine : 0;
    if (top_->mtime >= mtimecmp_[hart] || force_[hart]) value |= kTimerLine;
    if (ext_[hart]) value |= kExtLine;
    return value;
  }
  uint32_t driven(int hart) const { return lines_[hart]; }

  // a source latches its line until the hart clears it at the source
  void raise_ext(int hart) { ext_[hart] = 1; }

  // the interconnect is reset with the island
  void reset() {
    msip_[0] = msip_[1] = 0;
    for (int h = 0; h < kHarts; h++) {
      ext_[h] = force_[h] = 0;
      mtimecmp_[h] = ~0ull;
      lines_[h] = 0;
    }
    beats_.clear();
    aw_.clear();
    w_.clear();
    b_index_ = r_index_ = -1;
    awready_ = wready_ = arready_ = false;
    for (int h = 0; h < kHarts; h++) open_[h] = 0;
    if (settings_.timed) {
      timed_.clear();
      aw_order_.clear();
      aw_waiting_ = ar_waiting_ = Waiting();
      b_record_ = r_record_ = -1;
      hold_seen_ = false;
      hold_rise_ = 0;
      release_at_ = ~0ull;
      for (int h = 0; h < kHarts; h++) device_seen_[h] = false;
      awready_ = wready_ = arready_ = settings_.hold == 0;
      hold_ready(false);
    }
  }

  void sample(uint64_t cycle, bool functional_reset) {
    Vcw_dcls_top *t = top_;
    if (functional_reset) {
      if (t->axi_awvalid || t->axi_wvalid || t->axi_arvalid || t->axi_bready || t->axi_rready)
        fail("axi: valid or ready during the functional reset at cycle %lu", cycle);
      reset();
      return;
    }
    if (settings_.timed) {
      sample_timed(cycle);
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
      log_[request.id].push_back({cycle, true, request.addr, size, value, resp});
      int latency = int(random_() % (settings_.lat_max + 1));
      if ((request.addr & ~0xFu) == kMsipBase) latency += kMsipMinLatency;
      open(request.id, cycle);
      beats_.push_back({request.id, true, request.addr, 0, resp, cycle + 1 + latency});
    }
    if (t->axi_arvalid && arready_) {
      if (t->axi_arid > 1) fail("axi: arid %u", t->axi_arid);
      int resp = 0;
      uint64_t word = read(t->axi_araddr, resp);
      int size = int(t->axi_arsize);
      log_[t->axi_arid & 1].push_back(
          {cycle, false, t->axi_araddr, size, (word >> (8 * (t->axi_araddr & 7))) & size_mask(size), resp});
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
  void clear_memory() {
    std::fill(ram_.begin(), ram_.end(), 0);
    for (uint32_t offset = 0; offset < kTimerBytes; offset += 8)
      for (int i = 0; i < 8; i++) timer_ram_[offset + i] = uint8_t(timer_pattern(kTimerBase + offset) >> (8 * i));
  }
  uint64_t timer_word(uint32_t addr) const {
    uint64_t word = 0;
    for (int i = 0; i < 8; i++) word |= uint64_t(timer_ram_[(addr & (kTimerBytes - 8)) + i]) << (8 * i);
    return word;
  }
  const std::vector<Timed> &timed() const { return timed_; }
  void release_at(uint64_t cycle) { release_at_ = std::min(release_at_, cycle); }
  // core 0's held access, once the slave has answered it
  const Timed *held_answered() const {
    for (const Timed &access : timed_)
      if (access.id == 0 && access.device) return access.done ? &access : nullptr;
    return nullptr;
  }
  const std::vector<AxiAccess> &log(int hart) const { return log_[hart]; }
  void clear_log() {
    for (int h = 0; h < kHarts; h++) log_[h].clear();
  }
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

  void drive_timed() {
    const Timed *b = b_record_ >= 0 ? &timed_[b_record_] : nullptr;
    const Timed *r = r_record_ >= 0 ? &timed_[r_record_] : nullptr;
    top_->axi_bvalid = b != nullptr;
    top_->axi_bid = b ? b->id : 0;
    top_->axi_bresp = b ? b->resp : 0;
    top_->axi_rvalid = r != nullptr;
    top_->axi_rid = r ? r->id : 0;
    top_->axi_rresp = r ? r->resp : 0;
    top_->axi_rdata = r ? r->data : 0;
    top_->axi_rlast = r != nullptr;
    drive_lines();
  }

  // Every address is accepted at once, except while the first valid of the run is held. A device
  // access is answered in cycle a + BUS_TIMEOUT - 2 of its own valid, or one cycle later for the late
  // core's first one, and every other access two cycles after its handshake.
  void sample_timed(uint64_t cycle) {
    Vcw_dcls_top *t = top_;

    // responses of this edge
    if (b_record_ >= 0) answer(timed_[b_record_], t->axi_bready, cycle);
    if (r_record_ >= 0) answer(timed_[r_record_], t->axi_rready, cycle);

    // valids that rise in this cycle
    watch(aw_waiting_, t->axi_awvalid, int(t->axi_awid), t->axi_awaddr, cycle, "aw");
    watch(ar_waiting_, t->axi_arvalid, int(t->axi_arid), t->axi_araddr, cycle, "ar");
    if (t->axi_awvalid && aw_waiting_.rise == cycle && !t->axi_wvalid)
      fail("axi: awvalid of id %d rose without wvalid in cycle %lu", aw_waiting_.id, cycle);

    // address and data handshakes
    if (t->axi_awvalid && awready_) {
      accept(aw_waiting_, true, int(t->axi_awsize), cycle);
      aw_order_.push_back(timed_.size() - 1);
    }
    if (t->axi_wvalid && wready_) w_.push_back({0, true, 0, t->axi_wdata, int(t->axi_wstrb), 0});
    while (!aw_order_.empty() && !w_.empty()) {
      Timed &access = timed_[aw_order_.front()];
      aw_order_.pop_front();
      uint64_t lanes = w_.front().data;
      int strobe = w_.front().resp;
      w_.pop_front();
      access.data = (lanes >> (8 * (access.addr & 7))) & size_mask(access.size);
      if (access.device) {
        for (int i = 0; i < 8; i++)
          if (strobe & (1 << i)) timer_ram_[(access.addr & (kTimerBytes - 8)) + i] = uint8_t(lanes >> (8 * i));
      } else {
        access.resp = write(access.id, access.addr, access.size, lanes, strobe, access.data, cycle);
      }
      schedule(access, cycle);
    }
    if (t->axi_arvalid && arready_) {
      accept(ar_waiting_, false, int(t->axi_arsize), cycle);
      Timed &access = timed_.back();
      int resp = 0;
      access.data = access.device ? timer_word(access.addr) : read(access.addr, resp);
      access.resp = resp;
      schedule(access, cycle);
    }

    // next cycle
    b_record_ = pick_timed(true, cycle + 1);
    r_record_ = pick_timed(false, cycle + 1);
    bool ready = settings_.hold == 0 || (hold_seen_ && cycle + 1 >= hold_rise_ + settings_.hold);
    awready_ = wready_ = arready_ = ready;
    hold_ready(hold_seen_ && (cycle + 1 >= hold_rise_ + settings_.release || cycle + 1 >= release_at_));
  }

  void hold_ready(bool released) {
    if (settings_.stuck == "ar") arready_ = released;
    if (settings_.stuck == "aw") awready_ = released;
    if (settings_.stuck == "w") wready_ = released;
  }

  void watch(Waiting &waiting, bool valid, int id, uint32_t addr, uint64_t cycle, const char *channel) {
    if (!valid) {
      if (waiting.active) fail("axi: %svalid of id %d fell before its handshake in cycle %lu", channel, waiting.id, cycle);
      waiting.active = false;
      return;
    }
    if (waiting.active) {
      if (id != waiting.id || addr != waiting.addr)
        fail("axi: %sid or %saddr changed while %svalid was high in cycle %lu", channel, channel, channel, cycle);
      return;
    }
    waiting = {true, id, addr, cycle};
    if (!hold_seen_) {
      hold_seen_ = true;
      hold_rise_ = cycle;
    }
  }

  void accept(Waiting &waiting, bool write, int size, uint64_t cycle) {
    Timed access;
    access.id = waiting.id;
    access.write = write;
    access.addr = waiting.addr;
    access.size = size;
    access.rise = waiting.rise;
    access.accepted = cycle;
    access.device = waiting.addr >= kTimerBase && waiting.addr < kTimerBase + kTimerBytes;
    if (waiting.id > 1) fail("axi: id %d in cycle %lu", waiting.id, cycle);
    timed_.push_back(access);
    waiting.active = false;
  }

  // the log holds what the core must see, so a late response is an error there
  void schedule(Timed &access, uint64_t cycle) {
    int id = access.id & 1;
    access.handshake = cycle;
    if (access.device && !settings_.stuck.empty() && id == 0 && !device_seen_[0]) {
      // core 0's held access, answered late
      access.late = true;
      device_seen_[0] = true;
      access.due = cycle + 2;
    } else if (access.device) {
      access.late = !device_seen_[id] && settings_.late == id;
      device_seen_[id] = true;
      access.due = access.rise + settings_.bus_timeout - 2 + (access.late ? 1 : 0);
      if (access.due <= cycle)
        fail("axi: device access of id %d accepted in cycle %lu, too late for its response in cycle %lu", id, cycle,
             access.due);
    } else {
      access.due = cycle + 2;
    }
    access.paired = true;
    uint64_t value = access.write ? access.data
                                  : (access.data >> (8 * (access.addr & 7))) & size_mask(access.size);
    log_[id].push_back({cycle, access.write, access.addr, access.size, value, access.late ? 2 : access.resp});
    open(id, cycle);
  }

  void answer(Timed &access, bool ready, uint64_t cycle) {
    if (!ready) {
      fail("axi: %cready low with the response of id %d in cycle %lu", access.write ? 'b' : 'r', access.id, cycle);
      return;
    }
    access.answered = cycle;
    access.done = true;
    open_[access.id & 1]--;
    if (access.device && cycle != access.due)
      fail("axi: response of id %d at 0x%08x in cycle %lu, placed for %lu", access.id, access.addr, cycle, access.due);
  }

  int pick_timed(bool write, uint64_t cycle) {
    int choice = -1;
    for (size_t i = 0; i < timed_.size(); i++) {
      const Timed &access = timed_[i];
      if (access.done || !access.paired || access.write != write || access.due > cycle) continue;
      if (choice < 0 || access.due < timed_[choice].due) choice = int(i);
    }
    return choice;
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
    } else if (aligned == kMtimecmpBase || aligned == kMtimecmpBase + 8) {
      word = mtimecmp_[(aligned >> 3) & 1];
    } else if (aligned == kLineBase + kExtLineOffset) {
      word = uint64_t(ext_[0]) | (uint64_t(ext_[1]) << 32);
    } else if (aligned == kLineBase + kTimerForceOffset) {
      word = uint64_t(force_[0]) | (uint64_t(force_[1]) << 32);
    } else if (aligned == kLineBase + kPeriodOffset || aligned == kLineBase + kPeriodOffset + 8) {
      word = settings_.timer_period[(aligned >> 3) & 1];
    } else if (aligned == kLineBase + kLinesOffset) {
      word = uint64_t(lines(0)) | (uint64_t(lines(1)) << 32);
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
    if ((addr & ~15u) == kMtimecmpBase && size == 3) {
      mtimecmp_[(addr >> 3) & 1] = value;
      return 0;
    }
    if ((addr & ~7u) == kLineBase + kExtLineOffset && size == 2) {
      ext_[(addr >> 2) & 1] = value & 1;
      return 0;
    }
    if ((addr & ~7u) == kLineBase + kTimerForceOffset && size == 2) {
      force_[(addr >> 2) & 1] = value & 1;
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
  int ext_[kHarts] = {0, 0};
  int force_[kHarts] = {0, 0};
  uint64_t mtimecmp_[kHarts] = {~0ull, ~0ull};
  uint32_t lines_[kHarts] = {0, 0};
  std::vector<AxiAccess> log_[kHarts];
  bool end_seen_[kHarts] = {false, false};
  uint64_t end_code_[kHarts] = {0, 0};
  std::vector<std::pair<int, uint64_t>> shared_;
  std::vector<uint8_t> timer_ram_;
  std::vector<Timed> timed_;
  std::deque<size_t> aw_order_;
  Waiting aw_waiting_, ar_waiting_;
  int b_record_ = -1, r_record_ = -1;
  bool hold_seen_ = false;
  uint64_t hold_rise_ = 0;
  uint64_t release_at_ = ~0ull;
  bool device_seen_[kHarts] = {false, false};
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
            trap_kind = nullptr, trap_cause = nullptr, trap_tval = nullptr, step = nullptr, input_read = nullptr;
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
      if (settings.elf[h].empty()) continue;
      if (!split_elf_[h].load(settings.elf[h])) fail("cannot load %s", settings.elf[h].c_str());
      split_end_pc_[h] = split_elf_[h].symbols.count("cw_end_store") ? split_elf_[h].symbols["cw_end_store"] : 0;
    }
    if (!settings.lockstep_elf.empty()) {
      if (!lockstep_elf_.load(settings.lockstep_elf)) fail("cannot load %s", settings.lockstep_elf.c_str());
      lockstep_end_pc_ = lockstep_elf_.symbols.count("cw_end_store") ? lockstep_elf_.symbols["cw_end_store"] : 0;
    }
    for (int h = 0; h < kHarts; h++) {
      raises_[h].parse(settings.ext_raise[h]);
      debug_raises_[h].parse(settings.debug_raise[h]);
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
  void check_lines(int hart, const RetireEvent &event);
  void check_register_arbiter();
  uint32_t apb_read(uint32_t addr, bool *slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data);
  void wait_apb();
  void power_on();
  void functional_reset(uint64_t length);
  void select_mode(bool split, bool lock);
  void write_mode(uint32_t value);
  void load_programs();
  void start();
  bool run_to_end(uint64_t reset_at);
  void compare_with_spike();
  void cosimulate_harts();
  void compare_lockstep();
  void check_status_after_run();
  void check_contention();
  void check_interrupts();
  void check_lock();
  void configure_bus_timer();
  void check_bus_timer();
  void sample_devices();
  const Presented *presentation(int hart, uint32_t addr) const;
  void check_stuck();

  const ElfImage &elf(int hart) { return split_ ? split_elf_[hart] : lockstep_elf_; }
  uint64_t end_pc(int hart) const { return split_ ? split_end_pc_[hart] : lockstep_end_pc_; }

  const Settings &settings_;
  VerilatedContext *context_;
  std::unique_ptr<Vcw_dcls_top> top_;
  Slave slave_;
  Apb apb_;
  ElfImage split_elf_[kHarts];
  ElfImage lockstep_elf_;
  uint64_t split_end_pc_[kHarts] = {0, 0};
  uint64_t lockstep_end_pc_ = 0;
  RetirePort retire_[kHarts];
  vpiHandle func_rst_n_ = nullptr;
  vpiHandle regs_[5] = {};
  uint64_t cycle_ = 0;
  uint64_t run_cycle_ = 0;
  bool functional_reset_ = true;
  bool release_edge_ = false;
  bool running_ = false;
  std::vector<std::string> trace_[kHarts];
  std::vector<RetireEvent> events_[kHarts];
  bool trace_done_[kHarts] = {false, false};
  // core 0 wins the first meeting after every functional reset
  int register_last_winner_ = 1;
  uint64_t register_conflicts_ = 0;
  uint64_t register_requests_[kHarts] = {0, 0};

  // mode as written, and the mode of the current run
  uint32_t mode_ = 0;
  bool locked_ = false;
  bool split_ = true;
  std::shared_ptr<Apb::Op> late_mode_write_;
  uint32_t build_ = 0;

  // interrupt lines and what the harts took from them
  Raises raises_[kHarts];
  Raises debug_raises_[kHarts];
  uint64_t debug_until_[kHarts] = {0, 0};
  uint64_t debug_entries_[kHarts] = {0, 0};
  uint32_t history_[kHarts][kLineHistory] = {};
  uint64_t interrupts_[kHarts][12] = {};
  uint64_t mip_reads_[kHarts] = {0, 0};
  uint64_t same_rise_[12] = {};
  uint64_t one_sided_cycles_ = 0;
  uint32_t previous_lines_[kHarts] = {0, 0};

  // first fault interrupt of the run
  bool fault_irq_seen_ = false;
  uint64_t fault_irq_cycle_ = 0;

  // device ports of the cores and the release of the held channel
  vpiHandle dev_valid_[kHarts] = {}, dev_addr_[kHarts] = {}, dev_write_[kHarts] = {}, dev_rsp_[kHarts] = {};
  bool dev_last_[kHarts] = {false, false};
  std::vector<Presented> presented_[kHarts];
  bool release_posted_ = false;
  uint64_t release_cycle_ = 0;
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
    port.step = net(cores[h], "ret_step");
    port.input_read = net(cores[h], "ret_input_read");
    if (!settings_.stuck.empty()) {
      dev_valid_[h] = net(cores[h], "dev_req_valid");
      dev_addr_[h] = net(cores[h], "dev_req_addr");
      dev_write_[h] = net(cores[h], "dev_req_write");
      dev_rsp_[h] = net(cores[h], "dev_rsp_valid");
    }
    note("hart %d observed at %s", h, cores[h].c_str());
  }
  static const char *kRegPorts[] = {"apb_reg_valid", "reg0_req_valid", "reg0_req_ready", "reg1_req_valid",
                                    "reg1_req_ready"};
  for (int i = 0; i < 5; i++) regs_[i] = net(regs[0], kRegPorts[i]);
}

void Bench::tick() {
  apb_.drive(cycle_);
  top_->mtime = cycle_ / 4;
  if (running_ && split_)
    for (int h = 0; h < kHarts; h++) {
      if (raises_[h].hit(run_cycle_)) slave_.raise_ext(h);
      if (debug_raises_[h].hit(run_cycle_)) debug_until_[h] = run_cycle_ + kDebugWidth;
    }
  slave_.drive();
  // debug requests are pulses of a few cycles, so one can fall in a device wait and be missed
  bool debug[kHarts];
  for (int h = 0; h < kHarts; h++) debug[h] = running_ && split_ && run_cycle_ < debug_until_[h];
  top_->debug_req = uint8_t((debug[0] ? 1 : 0) | (debug[1] ? 2 : 0));
  top_->clk = 0;
  top_->eval();

  // everything seen here is what the rising edge takes
  for (int h = 0; h < kHarts; h++)
    history_[h][cycle_ % kLineHistory] = slave_.driven(h) | (debug[h] ? kDebugLine : 0);
  if (running_ && split_) {
    uint32_t rising[kHarts];
    for (int h = 0; h < kHarts; h++) rising[h] = slave_.driven(h) & ~previous_lines_[h];
    for (int cause : {3, 7, 11})
      if (rising[0] & rising[1] & (1u << cause)) same_rise_[cause]++;
    if ((slave_.driven(0) ^ slave_.driven(1)) & (kTimerLine | kExtLine)) one_sided_cycles_++;
  }
  for (int h = 0; h < kHarts; h++) previous_lines_[h] = slave_.driven(h);
  if (running_ && top_->fault_irq && !fault_irq_seen_) {
    fault_irq_seen_ = true;
    fault_irq_cycle_ = cycle_;
  }
  apb_.sample();
  // ahead of the slave, which can then accept a held address in the next cycle
  if (!functional_reset_ && running_ && split_) sample_devices();
  slave_.sample(cycle_, functional_reset_);
  if (!functional_reset_) {
    sample_retire();
    if (split_) check_register_arbiter();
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
    RetireEvent event{};
    event.step = vpi_read(port.step);
    event.pc = vpi_read(port.pc);
    event.insn = uint32_t(vpi_read(port.insn));
    event.trap_kind = int(vpi_read(port.trap_kind));
    event.cause = int(vpi_read(port.trap_cause));
    event.tval = vpi_read(port.trap_tval);
    event.rd = vpi_read(port.rd_we) ? int(vpi_read(port.rd)) : 0;
    event.value = vpi_read(port.rd_data);
    event.input_read = vpi_read(port.input_read) != 0;
    event.cycle = cycle_;
    uint32_t insn = (event.insn & 3) == 3 ? event.insn : (event.insn & 0xFFFF);
    char text[96];
    if (event.trap_kind == 1) {
      snprintf(text, sizeof text, "%016lx exception %d %016lx", event.pc, event.cause, event.tval);
    } else if (event.trap_kind == 2) {
      snprintf(text, sizeof text, "%016lx interrupt %d", event.pc, event.cause);
    } else if (event.trap_kind == 3) {
      snprintf(text, sizeof text, "%016lx debug %d", event.pc, event.cause);
    } else if (event.rd) {
      snprintf(text, sizeof text, "%016lx %08x x%d %016lx", event.pc, insn, event.rd, event.value);
    } else {
      snprintf(text, sizeof text, "%016lx %08x", event.pc, insn);
    }
    trace_[h].push_back(text);
    events_[h].push_back(event);
    if (split_) check_lines(h, event);
    if (event.trap_kind == 0 && event.pc == end_pc(h)) trace_done_[h] = true;
  }
}

// an interrupt, and every mip read, must be explained by the hart's own lines
void Bench::check_lines(int hart, const RetireEvent &event) {
  uint64_t span = std::min<uint64_t>(cycle_ + 1, kLineWindow);
  auto seen = [&](uint32_t bit, bool level) {
    for (uint64_t back = 0; back < span; back++)
      if (((history_[hart][(cycle_ - back) % kLineHistory] & bit) != 0) == level) return true;
    return false;
  };
  if (event.trap_kind == 3 && event.cause == 3) {
    debug_entries_[hart]++;
    if (!seen(kDebugLine, true))
      fail("hart %d took a debug request at cycle %lu with its own debug_req low for %lu cycles", hart, cycle_, span);
  }
  if (event.trap_kind == 2 && event.cause < 12) {
    interrupts_[hart][event.cause]++;
    if (!seen(1u << event.cause, true))
      fail("hart %d took interrupt %d at cycle %lu with its own line low for %lu cycles (lines 0x%03x, other hart "
           "0x%03x)", hart, event.cause, cycle_, span, slave_.driven(hart), slave_.driven(1 - hart));
  }
  bool csr = (event.insn & 0x7F) == 0x73 && ((event.insn >> 12) & 3) != 0;
  if (event.trap_kind == 0 && event.input_read && csr && (event.insn >> 20) == 0x344 && event.rd) {
    mip_reads_[hart]++;
    for (uint32_t bit : {kSoftLine, kTimerLine, kExtLine})
      if (!seen(bit, (event.value & bit) != 0))
        fail("hart %d read mip 0x%lx at cycle %lu, bit 0x%x differs from its own line in the last %lu cycles (lines "
             "0x%03x, other hart 0x%03x)", hart, event.value, cycle_, bit, span, slave_.driven(hart),
             slave_.driven(1 - hart));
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

// presentation on the rise of the request, response in the pulse that follows it
void Bench::sample_devices() {
  if (!dev_valid_[0] || !dev_valid_[1]) return;
  for (int h = 0; h < kHarts; h++) {
    bool valid = vpi_read(dev_valid_[h]);
    if (vpi_read(dev_rsp_[h]) && !presented_[h].empty() && !presented_[h].back().answered) {
      presented_[h].back().answered = true;
      presented_[h].back().response = cycle_;
    }
    if (valid && !dev_last_[h]) {
      Presented access;
      access.cycle = cycle_;
      access.addr = uint32_t(vpi_read(dev_addr_[h]));
      access.write = vpi_read(dev_write_[h]) != 0;
      presented_[h].push_back(access);
      if (h == 1 && settings_.release_after && access.addr == kTimerBase + kTimerStride)
        slave_.release_at(cycle_ + settings_.release_after);
    }
    dev_last_[h] = valid;
  }
}

const Presented *Bench::presentation(int hart, uint32_t addr) const {
  for (const Presented &access : presented_[hart])
    if (access.addr == addr) return &access;
  return nullptr;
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
  build_ = apb_read(kApbRegs + kRegBuild);
  mode_ = 0;
  locked_ = false;
}

// the apb read in the first cycle after the functional reset ends is served
void Bench::functional_reset(uint64_t length) {
  running_ = false;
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
  // MODE is in the power-on domain, so the reset keeps it
  uint32_t expected = (1u << kStatusInitDone) | (mode_ << kStatusSplit);
  if ((status->rdata & 0x3F) != expected)
    fail("STATUS 0x%08x in the first cycle after the reset, expected 0x%02x in bits 5 to 0", status->rdata, expected);
  note("functional reset: STATUS 0x%08x read in the first cycle after the reset", status->rdata);
}

// one MODE write in boot hold, refused while locked, and read back with STATUS.SPLIT
void Bench::write_mode(uint32_t value) {
  bool accepted = apb_write(kApbRegs + kRegMode, value);
  if (locked_ && accepted) fail("MODE write of %u accepted while locked", value);
  if (!locked_ && !accepted) fail("MODE write of %u refused in boot hold", value);
  if (accepted) mode_ = value;
  bool slverr = false;
  uint32_t mode = apb_read(kApbRegs + kRegMode, &slverr);
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  if (slverr || mode != mode_) fail("MODE reads 0x%x after a write of %u, expected %u", mode, value, mode_);
  if (((status >> kStatusSplit) & 1) != mode_)
    fail("STATUS.SPLIT %u with MODE %u", (status >> kStatusSplit) & 1, mode_);
}

// toggles between lockstep and split in boot hold, then the mode of the run
void Bench::select_mode(bool split, bool lock) {
  uint32_t wanted = split ? 1 : 0;
  uint32_t value = wanted ^ uint32_t(settings_.toggles & 1);
  for (int i = 0; i < settings_.toggles; i++, value ^= 1) write_mode(value);
  write_mode(wanted);
  if (settings_.toggles) note("mode: %d toggles in boot hold, MODE %u", settings_.toggles, mode_);
  if (!locked_ && !settings_.elf[1].empty() && !apb_write(kApbRegs + kRegBootAddr1, uint32_t(split_elf_[1].entry)))
    fail("BOOT_ADDR1 write refused");
  if (lock) {
    apb_write(kApbRegs + kRegLock, kLockKey1);
    apb_write(kApbRegs + kRegLock, kLockKey2);
    uint32_t status = apb_read(kApbRegs + kRegStatus);
    if (!((status >> kStatusLocked) & 1)) fail("lock sequence did not lock, STATUS 0x%08x", status);
    locked_ = true;
    write_mode(wanted ^ 1);
    write_mode(wanted);
    note("mode: locked with MODE %u, writes refused", mode_);
  }
  if (mode_ != wanted) fail("MODE %u cannot be set to %u for this run", mode_, wanted);
  split_ = mode_ == 1;
}

// both images through the apb window, with each hart's bss and the device memory cleared as spike
// sees them
void Bench::load_programs() {
  slave_.clear_memory();
  for (int h = 0; h < (split_ ? kHarts : 1); h++) {
    for (const auto &segment : elf(h).segments) {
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
    for (const auto &fill : elf(h).zero_fill)
      for (uint64_t addr = fill.first & ~3ull; addr < fill.first + fill.second; addr += 4)
        apb_.post(true, (addr >= kDtcmBase ? kApbDtcm : kApbItcm) + (addr & (kTcmBytes - 1)), 0);
  }
  wait_apb();
}

void Bench::start() {
  for (int h = 0; h < kHarts; h++) {
    trace_[h].clear();
    events_[h].clear();
    trace_done_[h] = false;
    presented_[h].clear();
    dev_last_[h] = false;
  }
  release_posted_ = false;
  slave_.clear_end();
  slave_.clear_shared();
  slave_.clear_log();
  for (int h = 0; h < kHarts; h++) debug_until_[h] = 0;
  if (!apb_write(kApbRegs + kRegCtrl, 1)) fail("RUN refused");
  run_cycle_ = 0;
  running_ = true;

  // MODE is refused once RUN is set, with either value
  for (uint32_t value : {mode_ ^ 1, mode_}) {
    auto refused = apb_.post(true, kApbRegs + kRegMode, value);
    wait_apb();
    if (!refused->slverr) fail("MODE write of %u accepted while RUN is set", value);
  }
  bool slverr = false;
  uint32_t mode = apb_read(kApbRegs + kRegMode, &slverr);
  if (mode != mode_ || slverr) fail("MODE reads 0x%x after the refused writes, expected %u", mode, mode_);
  late_mode_write_.reset();
}

bool Bench::run_to_end(uint64_t reset_at) {
  int harts = split_ ? kHarts : 1;
  while (run_cycle_ < settings_.timeout) {
    tick();
    if (reset_at && run_cycle_ == reset_at) return false;
    // a MODE write in mid-run is refused and changes nothing
    if (settings_.mode_write_at && run_cycle_ == settings_.mode_write_at)
      late_mode_write_ = apb_.post(true, kApbRegs + kRegMode, mode_ ^ 1);
    // the programs wait for this write once the held transfer is over
    if (!settings_.stuck.empty() && !release_posted_ && slave_.held_answered()) {
      apb_.post(true, kApbRegs + kRegScrubInterval, kStuckRelease);
      release_posted_ = true;
      release_cycle_ = run_cycle_;
    }
    bool done = trace_done_[0] && trace_done_[1];
    for (int h = 0; h < harts; h++) done = done && slave_.ended(h);
    if (done) break;
  }
  wait_apb();
  for (int h = 0; h < harts; h++) {
    if (!slave_.ended(h)) fail("hart %d never reached its end store", h);
    else if (slave_.end_code(h) != 0) fail("hart %d ended with code 0x%lx", h, slave_.end_code(h));
  }
  if (late_mode_write_) {
    if (!late_mode_write_->done || !late_mode_write_->slverr)
      fail("MODE write at run cycle %lu was not refused", settings_.mode_write_at);
    if (apb_read(kApbRegs + kRegMode) != mode_)
      fail("MODE changed by the write at run cycle %lu", settings_.mode_write_at);
    else note("mode: write at run cycle %lu refused", settings_.mode_write_at);
  }
  return true;
}

void Bench::compare_with_spike() {
  for (int h = 0; h < kHarts; h++) {
    std::vector<std::string> reference = spike_trace(settings_.spike_log[h], split_elf_[h].entry, split_end_pc_[h]);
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

// each hart replayed on its own spike hart, interrupts where the island took them
void Bench::cosimulate_harts() {
  uint32_t debug_addr = apb_read(kApbRegs + kRegDebugAddr);
  for (int h = 0; h < kHarts; h++) {
    std::string path = settings_.out_dir + "/rtl_trace" + std::to_string(h) + ".txt";
    FILE *out = fopen(path.c_str(), "w");
    for (const std::string &line : trace_[h]) fprintf(out, "%s\n", line.c_str());
    if (out) fclose(out);
    CosimHart target;
    target.id = uint32_t(h);
    target.boot = split_elf_[h].entry;
    target.debug_addr = debug_addr | (h ? kHalf : 0);
    target.itcm_base = kItcmBase + uint32_t(h) * kHalf;
    target.dtcm_base = kDtcmBase + uint32_t(h) * kHalf;
    target.tcm_bytes = kHalf;
    size_t compared = 0;
    std::string difference = cosimulate(split_elf_[h], events_[h], slave_.log(h), target, compared);
    if (!difference.empty())
      fail("hart %d cosim: %s", h, difference.c_str());
    else
      note("hart %d: %zu retire events equal to spike in co-simulation, %zu device accesses", h, compared,
           slave_.log(h).size());
  }
}

// in lockstep the checker retires exactly the main core's stream, which spike ran alone
void Bench::compare_lockstep() {
  std::vector<std::string> reference =
      spike_trace(settings_.lockstep_spike_log, lockstep_elf_.entry, lockstep_end_pc_);
  size_t limit = std::min(reference.size(), trace_[0].size());
  size_t index = 0;
  while (index < limit && reference[index] == trace_[0][index]) index++;
  if (index < limit)
    fail("lockstep retire %zu: rtl '%s' spike '%s'", index, trace_[0][index].c_str(), reference[index].c_str());
  else if (reference.size() != trace_[0].size())
    fail("lockstep retired %zu events, spike %zu", trace_[0].size(), reference.size());
  if (trace_[1] != trace_[0])
    fail("checker retired %zu events, main %zu, streams differ", trace_[1].size(), trace_[0].size());
  note("lockstep: %zu retirements equal to spike, checker stream equal", index);
}

// split: no alarm, no checkpoint and no periodic self-test; lockstep: checkpoints and the periodic
// self-test as built
void Bench::check_status_after_run() {
  uint32_t status = apb_read(kApbRegs + kRegStatus);
  if (((status >> kStatusSplit) & 1) != uint32_t(split_) || !((status >> kStatusRun) & 1))
    fail("STATUS 0x%08x after a %s run", status, split_ ? "split" : "lockstep");
  if ((status >> kStatusRollback) & 3) fail("STATUS 0x%08x shows rollback or replay", status);
  uint32_t faults = apb_read(kApbRegs + kRegFaultStatus);
  uint32_t expected = 0;
  for (const Timed &access : slave_.timed())
    if (access.late) expected = 1u << kFaultBusTimeout;
  if (faults != expected)
    fail("FAULT_STATUS 0x%08x after a %s run, expected 0x%08x", faults, split_ ? "split" : "lockstep", expected);
  if (apb_read(kApbRegs + kRegAlarmCount)) fail("ALARM_COUNT not zero");
  uint32_t checkpoints = apb_read(kApbRegs + kRegCkptCount);
  if (split_ && checkpoints) fail("CKPT_COUNT not zero in split mode");
  if (!split_ && ((build_ >> kBuildRollback) & 1) && !checkpoints)
    fail("CKPT_COUNT zero after a lockstep run with device accesses");
  uint32_t selftest = apb_read(kApbRegs + kRegSelftestStatus);
  bool periodic = !split_ && ((build_ >> kBuildPeriodicSelftest) & 1) && apb_read(kApbRegs + kRegSelftestPeriod);
  if (!((selftest >> kSelftestBootDone) & 1) || ((selftest >> kSelftestFail) & 1) ||
      ((selftest >> kSelftestPeriodic) & 1) != uint32_t(periodic))
    fail("SELFTEST_STATUS 0x%08x, expected the boot self-test done and PERIODIC %d", selftest, periodic);
  note("status: %s run, CKPT_COUNT %u, SELFTEST_STATUS 0x%08x", split_ ? "split" : "lockstep", checkpoints, selftest);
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

// every hart took timer and external interrupts of its own, with the other hart's lines high
// alone for a while
void Bench::check_interrupts() {
  if (!settings_.timer_period[0] && !raises_[0].given) return;
  for (int h = 0; h < kHarts; h++) {
    note("hart %d: %lu external, %lu timer, %lu software interrupts, %lu mip reads", h, interrupts_[h][11],
         interrupts_[h][7], interrupts_[h][3], mip_reads_[h]);
    if (!interrupts_[h][11] || !interrupts_[h][7])
      fail("hart %d did not take both a timer and an external interrupt", h);
    if (!mip_reads_[h]) fail("hart %d never read mip", h);
    note("hart %d: %lu debug entries", h, debug_entries_[h]);
    if (debug_raises_[h].given && !debug_entries_[h]) fail("hart %d never took a debug request", h);
  }
  note("lines: timer rose on both harts in the same cycle %lu times, external %lu times, %lu cycles with a timer "
       "or external line high on one hart only",
       same_rise_[7], same_rise_[11], one_sided_cycles_);
  if (settings_.expect_same && (!same_rise_[7] || !same_rise_[11]))
    fail("the timer or external lines of the two harts never rose in the same cycle");
  if (!one_sided_cycles_) fail("no cycle with a line high on one hart only");
}

// after a functional reset MODE takes writes until the lock, and none after it
void Bench::check_lock() {
  functional_reset(3);
  write_mode(0);
  write_mode(1);
  select_mode(true, true);
  note("lock: MODE refused after RUN and after the lock");
}

// BUS_TIMEOUT and FAULT_IRQ_EN of the bus timer tests, in boot hold
void Bench::configure_bus_timer() {
  if (!settings_.timed) return;
  if (!apb_write(kApbRegs + kRegBusTimeout, settings_.bus_timeout) ||
      apb_read(kApbRegs + kRegBusTimeout) != settings_.bus_timeout)
    fail("BUS_TIMEOUT %u not taken", settings_.bus_timeout);
  if (!apb_write(kApbRegs + kRegFaultIrqEn, settings_.fault_irq_en) ||
      apb_read(kApbRegs + kRegFaultIrqEn) != settings_.fault_irq_en)
    fail("FAULT_IRQ_EN %u not taken", settings_.fault_irq_en);
}

// Both harts run one program from the same offset and present their first device access in the same
// cycle. The cycles below are those of the bus, with a the rise of an access's own valid.
void Bench::check_bus_timer() {
  if (!settings_.timed || !settings_.stuck.empty()) return;
  const Timed *first[kHarts] = {nullptr, nullptr};
  const Timed *late = nullptr;
  for (const Timed &access : slave_.timed()) {
    if (access.device && !first[access.id & 1]) first[access.id & 1] = &access;
    if (access.late && !late) late = &access;
  }
  for (int h = 0; h < kHarts; h++)
    if (!first[h]) {
      fail("hart %d made no device access", h);
      return;
    }
  for (int h = 0; h < kHarts; h++)
    note("bus timer: hart %d %s 0x%08x, valid in cycle %lu, address handshake a + %lu, response a + %lu%s", h,
         first[h]->write ? "store" : "load", first[h]->addr, first[h]->rise, first[h]->accepted - first[h]->rise,
         first[h]->answered - first[h]->rise, first[h]->late ? ", late" : "");

  // same presentation: every earlier retirement in the same cycle on both harts
  std::vector<const RetireEvent *> before[kHarts];
  for (int h = 0; h < kHarts; h++)
    for (const RetireEvent &event : events_[h])
      if (event.cycle < first[0]->rise) before[h].push_back(&event);
  if (before[0].empty() || before[0].size() != before[1].size()) {
    fail("harts retired %zu and %zu events before cycle %lu, so they did not meet on the bus", before[0].size(),
         before[1].size(), first[0]->rise);
  } else {
    for (size_t i = 0; i < before[0].size(); i++) {
      const RetireEvent &zero = *before[0][i], &one = *before[1][i];
      if (zero.cycle != one.cycle || (zero.pc & (kHalf - 1)) != (one.pc & (kHalf - 1)) || zero.insn != one.insn) {
        fail("retirement %zu: hart 0 pc 0x%lx in cycle %lu, hart 1 pc 0x%lx in cycle %lu, so they did not meet on the "
             "bus", i, zero.pc, zero.cycle, one.pc, one.cycle);
        break;
      }
      if (i + 1 == before[0].size())
        note("bus timer: %zu retirements in the same cycles on both harts, the last in cycle %lu", before[0].size(),
             zero.cycle);
    }
  }
  for (int h = 0; h < kHarts; h++)
    if (first[h]->addr != kTimerBase + uint32_t(h) * kTimerStride)
      fail("first device access of id %d is to 0x%08x, expected 0x%08x", h, first[h]->addr,
           kTimerBase + uint32_t(h) * kTimerStride);
  if (first[0]->write != first[1]->write) fail("the first device accesses of the two harts use different channels");
  if (first[1]->rise <= first[0]->rise)
    fail("hart 1's valid rose in cycle %lu, hart 0's in %lu; core 0 wins the first meeting", first[1]->rise,
         first[0]->rise);
  note("bus timer: hart 1's valid rose %lu cycles after hart 0's and %lu after hart 0's address handshake",
       first[1]->rise - first[0]->rise, first[1]->rise - first[0]->accepted);

  // timeout report: FAULT_STATUS.BUS_TIMEOUT and fault_irq in a + BUS_TIMEOUT + 1
  uint32_t address = apb_read(kApbRegs + kRegBusErrAddr);
  if (late) {
    uint64_t expected = late->rise + settings_.bus_timeout + 1;
    if (!fault_irq_seen_)
      fail("no fault_irq for the timeout of hart %d, expected in cycle %lu (a + %u)", late->id, expected,
           settings_.bus_timeout + 1);
    else if (fault_irq_cycle_ != expected)
      fail("fault_irq rose in cycle %lu (a + %ld of hart %d), expected %lu (a + %u)", fault_irq_cycle_,
           int64_t(fault_irq_cycle_ - late->rise), late->id, expected, settings_.bus_timeout + 1);
    if (address != late->addr) fail("BUS_ERR_ADDR 0x%08x, expected 0x%08x", address, late->addr);
    if (fault_irq_seen_)
      note("bus timer: timeout of hart %d reported in a + %ld, BUS_ERR_ADDR 0x%08x", late->id,
           int64_t(fault_irq_cycle_ - late->rise), address);
  } else {
    if (fault_irq_seen_)
      fail("fault_irq rose in cycle %lu (a + %ld of hart 0, a + %ld of hart 1), and no access was answered late",
           fault_irq_cycle_, int64_t(fault_irq_cycle_ - first[0]->rise), int64_t(fault_irq_cycle_ - first[1]->rise));
    if (address) fail("BUS_ERR_ADDR 0x%08x with no access answered late", address);
  }

  // device words: the store's value, and the result word that each program leaves
  for (int h = 0; h < kHarts; h++) {
    const Timed &access = *first[h];
    uint64_t stored = ~timer_pattern(access.addr);
    uint64_t result = access.late ? kTimerFaulted : (access.write ? stored : timer_pattern(access.addr)) + 1;
    if (access.write && slave_.timer_word(access.addr) != stored)
      fail("device word 0x%08x is 0x%lx, expected hart %d's store 0x%lx", access.addr, slave_.timer_word(access.addr), h,
           stored);
    uint64_t seen = slave_.timer_word(access.addr + kTimerResultOffset);
    if (seen != result)
      fail("result word of hart %d is 0x%lx, expected 0x%lx", h, seen, result);
  }
}

// Core 0's first device access holds its channel past its timeout in cycle a + BUS_TIMEOUT, with a the
// rise of its valid. Core 1's access to that channel completes with an error without being issued,
// either in a + BUS_TIMEOUT + 1 when it already waits for the channel, or in t + 3 when presented in
// cycle t with the channel held in t + 2. An access to the other channel is issued as usual.
void Bench::check_stuck() {
  if (settings_.stuck.empty()) return;
  uint32_t held_addr = kTimerBase, other_addr = kTimerBase + kTimerStride;
  uint32_t next_addr = other_addr + kStuckNextOffset;
  bool held_write = settings_.stuck != "ar";
  uint64_t timeout = settings_.bus_timeout;
  const Timed *held = nullptr, *first = nullptr, *next = nullptr;
  for (const Timed &access : slave_.timed()) {
    if (access.id == 0 && access.addr == held_addr && !held) held = &access;
    if (access.id == 1 && access.addr == other_addr && !first) first = &access;
    if (access.id == 1 && access.addr == next_addr && !next) next = &access;
  }
  if (!held) {
    fail("stuck: hart 0's access to 0x%08x never completed on the bus", held_addr);
    return;
  }
  uint64_t a = held->rise;
  note("stuck: hart 0 %s 0x%08x, valid in cycle %lu, %s handshake a + %lu, late response a + %lu, release write in "
       "run cycle %lu", held->write ? "store" : "load", held_addr, a, settings_.stuck.c_str(), held->handshake - a,
       held->answered - a, release_cycle_);
  if (held->write != held_write) fail("stuck: hart 0's first device access is a %s", held->write ? "store" : "load");
  const Presented *own = presentation(0, held_addr);
  if (own)
    note("stuck: hart 0 presented 0x%08x in cycle %lu (a %+ld)", held_addr, own->cycle, int64_t(own->cycle - a));
  if (held->handshake <= a + timeout) {
    fail("stuck: held transfer accepted in cycle %lu, not after the timeout in cycle %lu", held->handshake,
         a + timeout);
    return;
  }

  // core 0: error response in a + BUS_TIMEOUT, report in the cycle after
  if (!own || !own->answered)
    fail("stuck: no response to hart 0's access to 0x%08x at its port, expected in cycle %lu (a + %lu)", held_addr,
         a + timeout, timeout);
  else if (own->response != a + timeout)
    fail("stuck: hart 0's response in cycle %lu (a + %ld), expected %lu (a + %lu)", own->response,
         int64_t(own->response - a), a + timeout, timeout);
  if (!fault_irq_seen_)
    fail("stuck: no fault_irq, expected in cycle %lu (a + %lu)", a + timeout + 1, timeout + 1);
  else if (fault_irq_cycle_ != a + timeout + 1)
    fail("stuck: fault_irq rose in cycle %lu (a + %ld), expected %lu (a + %lu)", fault_irq_cycle_,
         int64_t(fault_irq_cycle_ - a), a + timeout + 1, timeout + 1);
  uint32_t address = apb_read(kApbRegs + kRegBusErrAddr);
  if (address != held_addr) fail("stuck: BUS_ERR_ADDR 0x%08x, expected hart 0's 0x%08x", address, held_addr);

  // core 1's first access
  const Presented *other = presentation(1, other_addr);
  bool same = other && other->write == held_write;
  bool refused = false;
  if (!other) {
    fail("stuck: hart 1 never presented its access to 0x%08x", other_addr);
  } else if (same && other->cycle + 2 > held->handshake) {
    // the channel is free again in t + 2
    if (!first || !first->done || first->late)
      fail("stuck: hart 1 presented 0x%08x in cycle %lu, after the held handshake in %lu, and it was not issued and "
           "answered", other_addr, other->cycle, held->handshake);
    else
      note("stuck: hart 1 presented 0x%08x in cycle %lu (a %+ld) with the channel free from a %+ld, valid in a %+ld",
           other_addr, other->cycle, int64_t(other->cycle - a), int64_t(held->handshake + 1 - a),
           int64_t(first->rise - a));
  } else if (same) {
    refused = true;
    uint64_t expected = 0;
    const char *rule = "";
    if (other->cycle + 6 <= a + timeout) {
      expected = a + timeout + 1;
      rule = "waiting in the timeout cycle, a + BUS_TIMEOUT + 1";
    } else if (other->cycle + 2 >= a + timeout) {
      expected = other->cycle + 3;
      rule = "presented in cycle t with the channel held, t + 3";
    } else {
      fail("stuck: hart 1 presented in cycle %lu, too close to the timeout in cycle %lu for a stated response cycle",
           other->cycle, a + timeout);
    }
    if (first)
      fail("stuck: hart 1's %s to 0x%08x was issued, valid in cycle %lu, handshake in %lu",
           held_write ? "store" : "load", other_addr, first->rise, first->handshake);
    if (expected && !other->answered)
      fail("stuck: hart 1 presented 0x%08x in cycle %lu and got no response, expected in cycle %lu (%s)", other_addr,
           other->cycle, expected, rule);
    else if (expected && other->response != expected)
      fail("stuck: hart 1 presented 0x%08x in cycle %lu, response in cycle %lu, expected %lu (%s)", other_addr,
           other->cycle, other->response, expected, rule);
    if (other->answered && !first)
      note("stuck: hart 1 presented 0x%08x in cycle %lu (a %+ld), response in cycle %lu (a %+ld), not issued",
           other_addr, other->cycle, int64_t(other->cycle - a), other->response, int64_t(other->response - a));
  } else if (!first || !first->done) {
    fail("stuck: hart 1's %s to 0x%08x on the other channel was not issued and answered",
         other->write ? "store" : "load", other_addr);
  } else {
    if (first->handshake > held->handshake)
      fail("stuck: hart 1's access on the other channel waited for the held one, handshake in cycle %lu after %lu",
           first->handshake, held->handshake);
    note("stuck: hart 1 %s 0x%08x on the other channel, valid in cycle %lu (a %+ld), response in a %+ld",
         first->write ? "store" : "load", other_addr, first->rise, int64_t(first->rise - a),
         int64_t(first->answered - a));
  }

  // nothing of core 1 on the held channel until the cycle after the handshake
  for (const Timed &access : slave_.timed())
    if (access.id == 1 && access.write == held_write && access.rise <= held->handshake)
      fail("stuck: hart 1's access to 0x%08x rose in cycle %lu, with the channel held until cycle %lu", access.addr,
           access.rise, held->handshake);
  if (!next || !next->done || next->late)
    fail("stuck: hart 1's access to 0x%08x after the release was not issued and answered", next_addr);
  else
    note("stuck: hart 1's next access issued in cycle %lu, %lu cycles after the held handshake", next->rise,
         next->rise - held->handshake);

  // device words and the result words of the programs
  auto expect_word = [&](uint32_t addr, uint64_t value, const char *what) {
    uint64_t seen = slave_.timer_word(addr);
    if (seen != value) fail("stuck: %s at 0x%08x is 0x%lx, expected 0x%lx", what, addr, seen, value);
  };
  auto final_word = [](bool stored, uint32_t addr) { return stored ? ~timer_pattern(addr) : timer_pattern(addr); };
  expect_word(held_addr, final_word(held_write, held_addr), "device word");
  expect_word(held_addr + kTimerResultOffset, kTimerFaulted, "hart 0's result word");
  if (other) {
    expect_word(other_addr, final_word(other->write && !refused, other_addr), "device word");
    expect_word(other_addr + kTimerResultOffset, refused ? kTimerFaulted : final_word(other->write, other_addr) + 1,
                "hart 1's result word");
  }
  expect_word(next_addr, final_word(held_write, next_addr), "device word");
  expect_word(other_addr + kStuckNextResultOffset, final_word(held_write, next_addr) + 1, "hart 1's next result word");
}

int Bench::run() {
  power_on();
  for (size_t phase = 0; phase < settings_.phases.size(); phase++) {
    if (phase) functional_reset(4);
    select_mode(settings_.phases[phase] == "split", int(phase) == settings_.lock_phase);
    configure_bus_timer();
    load_programs();
    start();
    if (phase == 0 && settings_.reset_at) {
      // reset in mid-traffic, then the programs again from a fresh image
      if (run_to_end(settings_.reset_at)) fail("programs ended before the reset at cycle %lu", settings_.reset_at);
      note("functional reset at run cycle %lu", run_cycle_);
      functional_reset(4);
      select_mode(split_, false);
      load_programs();
      start();
    }
    run_to_end(0);
    running_ = false;
    if (split_) {
      check_bus_timer();
      check_stuck();
    }
    if (!split_)
      compare_lockstep();
    else if (settings_.cosim)
      cosimulate_harts();
    else
      compare_with_spike();
    check_status_after_run();
    if (split_) {
      check_contention();
      check_interrupts();
    }
  }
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
    if (const char *v = value("+lockstep_elf=")) settings.lockstep_elf = v;
    if (const char *v = value("+lockstep_spike=")) settings.lockstep_spike_log = v;
    if (const char *v = value("+out=")) settings.out_dir = v;
    if (const char *v = value("+seed=")) settings.seed = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+ready=")) settings.ready_pct = std::atoi(v);
    if (const char *v = value("+lat=")) settings.lat_max = std::atoi(v);
    if (const char *v = value("+reset_at=")) settings.reset_at = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+contend=")) settings.contend_rounds = std::atoi(v);
    if (const char *v = value("+timeout=")) settings.timeout = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+period0=")) settings.timer_period[0] = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+period1=")) settings.timer_period[1] = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+ext0=")) settings.ext_raise[0] = v;
    if (const char *v = value("+ext1=")) settings.ext_raise[1] = v;
    if (const char *v = value("+debug0=")) settings.debug_raise[0] = v;
    if (const char *v = value("+debug1=")) settings.debug_raise[1] = v;
    if (const char *v = value("+toggle=")) settings.toggles = std::atoi(v);
    if (const char *v = value("+lock_phase=")) settings.lock_phase = std::atoi(v);
    if (const char *v = value("+mode_write_at=")) settings.mode_write_at = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+phases=")) {
      settings.phases.clear();
      std::string text = v;
      for (size_t begin = 0; begin <= text.size();) {
        size_t comma = text.find(',', begin);
        if (comma == std::string::npos) comma = text.size();
        settings.phases.push_back(text.substr(begin, comma - begin));
        begin = comma + 1;
      }
    }
    if (const char *v = value("+bus_timeout=")) settings.bus_timeout = uint32_t(std::strtoul(v, nullptr, 0));
    if (const char *v = value("+fault_irq_en=")) settings.fault_irq_en = uint32_t(std::strtoul(v, nullptr, 0));
    if (const char *v = value("+hold=")) settings.hold = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+late=")) settings.late = std::atoi(v);
    if (const char *v = value("+stuck=")) settings.stuck = v;
    if (const char *v = value("+release=")) settings.release = std::strtoull(v, nullptr, 0);
    if (const char *v = value("+release_after=")) settings.release_after = std::strtoull(v, nullptr, 0);
    if (arg == "+timed") settings.timed = true;
    if (arg == "+lock") settings.lock = true;
    if (arg == "+cosim") settings.cosim = true;
    if (arg == "+expect_same") settings.expect_same = true;
  }
  if (settings.timed && settings.bus_timeout < 16) {
    std::printf("FAIL +timed needs +bus_timeout of 16 or more\nTEST FAILED\n");
    return 1;
  }
  if (!settings.stuck.empty() &&
      (!settings.timed || (settings.stuck != "ar" && settings.stuck != "aw" && settings.stuck != "w") ||
       settings.release <= settings.bus_timeout + 16)) {
    std::printf("FAIL +stuck needs +timed, a channel of ar, aw or w, and +release above +bus_timeout + 16\n"
                "TEST FAILED\n");
    return 1;
  }
  for (const std::string &phase : settings.phases)
    if (phase != "split" && phase != "lockstep") {
      std::printf("FAIL unknown phase %s\nTEST FAILED\n", phase.c_str());
      return 1;
    }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  int failures;
  {
    Bench bench(settings, context.get());
    failures = bench.run();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  }
  std::printf("%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
