#include <fstream>
#include <sstream>

#include "tb.h"

namespace {

enum Device { kRam, kHost, kSensor, kActuator, kSlow, kSlverr, kDecerr };

const char *resp_name(int resp) {
  static const char *names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

uint64_t size_mask(int size) { return size >= 3 ? ~0ull : ((1ull << (8 << size)) - 1); }

uint8_t lane_strobe(uint32_t addr, int size) { return uint8_t(((1u << (1 << size)) - 1) << (addr & 7)); }

}  // namespace

AxiSlave::AxiSlave(Vcw_dcls_top *top, const Options &options)
    : top_(top), options_(options), random_(options.seed * 0x9E3779B97F4A7C15ull + 7) {
  ram_.assign(kRamBytes, 0);
  slow_.assign(0x1000, 0);
}

bool AxiSlave::ready_roll() { return int(random_() % 100) < options_.ready_pct; }

int AxiSlave::latency_roll(uint32_t addr) {
  int span = options_.lat_max - options_.lat_min;
  int latency = options_.lat_min + (span > 0 ? int(random_() % (span + 1)) : 0);
  if (decode(addr) == kSlow) latency += options_.slow_latency;
  return latency;
}

int AxiSlave::decode(uint32_t addr) const {
  if (addr >= kRamBase && addr < kRamBase + kRamBytes) return kRam;
  if ((addr & ~0xFFFu) == kEndAddr) return kHost;
  if ((addr & ~0xFFFu) == kSensorAddr) return kSensor;
  if ((addr & ~0xFFFu) == kActuatorBase) return kActuator;
  if ((addr & ~0xFFFu) == kSlowBase) return kSlow;
  if ((addr & ~0xFFFu) == kSlverrBase) return kSlverr;
  return kDecerr;
}

uint64_t AxiSlave::device_read(uint32_t addr, int &resp) {
  uint32_t aligned = addr & ~7u;
  uint64_t word = 0;
  resp = 0;
  switch (decode(addr)) {
    case kRam:
      for (int i = 0; i < 8; i++) word |= uint64_t(ram_[aligned - kRamBase + i]) << (8 * i);
      break;
    case kHost:
      if (aligned == kMtimecmpAddr) word = mtimecmp_;
      if (lines_.count(aligned)) word = lines_[aligned];
      break;
    case kSensor:
      if (aligned == kSensorAddr) {
        word = kSensorFirst + kSensorStep * sensor_pops_;
        sensor_pops_++;
      } else if (aligned == kSensorCountAddr) {
        word = sensor_pops_;
      }
      break;
    case kActuator:
      word = actuator_[(aligned & 0xFFF) >> 3];
      break;
    case kSlow:
      for (int i = 0; i < 8; i++) word |= uint64_t(slow_[(aligned & 0xFFF) + i]) << (8 * i);
      break;
    case kSlverr:
      resp = 2;
      break;
    default:
      resp = 3;
      break;
  }
  return word;
}

int AxiSlave::device_write(uint32_t addr, int size, uint64_t data, uint8_t strb) {
  uint32_t aligned = addr & ~7u;
  auto merge = [&](uint8_t *bytes) {
    for (int i = 0; i < 8; i++)
      if (strb & (1 << i)) bytes[i] = uint8_t(data >> (8 * i));
  };
  switch (decode(addr)) {
    case kRam:
      merge(&ram_[aligned - kRamBase]);
      return 0;
    case kHost: {
      uint64_t value = (data >> (8 * (addr & 7))) & size_mask(size);
      if (aligned == kEndAddr && !end_seen_) {
        end_seen_ = true;
        end_code_ = value;
      } else if (aligned == kConsoleAddr) {
        fputc(int(value & 0xFF), stdout);
      } else if (aligned == kSoftLineAddr || aligned == kExtLineAddr || aligned == kDebugLineAddr) {
        uint8_t bytes[8];
        for (int i = 0; i < 8; i++) bytes[i] = uint8_t(lines_[aligned] >> (8 * i));
        merge(bytes);
        uint64_t line = 0;
        for (int i = 0; i < 8; i++) line |= uint64_t(bytes[i]) << (8 * i);
        lines_[aligned] = line;
      } else if (aligned == kMtimecmpAddr) {
        uint8_t bytes[8];
        for (int i = 0; i < 8; i++) bytes[i] = uint8_t(mtimecmp_ >> (8 * i));
        merge(bytes);
        mtimecmp_ = 0;
        for (int i = 0; i < 8; i++) mtimecmp_ |= uint64_t(bytes[i]) << (8 * i);
      }
      return 0;
    }
    case kSensor:
      return 0;
    case kActuator: {
      uint8_t bytes[8];
      uint64_t &reg = actuator_[(aligned & 0xFFF) >> 3];
      for (int i = 0; i < 8; i++) bytes[i] = uint8_t(reg >> (8 * i));
      merge(bytes);
      reg = 0;
      for (int i = 0; i < 8; i++) reg |= uint64_t(bytes[i]) << (8 * i);
      return 0;
    }
    case kSlow:
      merge(&slow_[aligned & 0xFFF]);
      return 0;
    case kSlverr:
      return 2;
    default:
      return 3;
  }
}

void AxiSlave::drive() {
  top_->axi_awready = awready_;
  top_->axi_wready = wready_;
  top_->axi_arready = arready_;
  top_->axi_rvalid = rvalid_;
  top_->axi_rdata = rvalid_ ? r_beat_.data : 0;
  top_->axi_rresp = rvalid_ ? r_beat_.resp : 0;
  top_->axi_rid = rvalid_ ? r_beat_.id : 0;
  top_->axi_rlast = rvalid_;
  top_->axi_bvalid = bvalid_;
  top_->axi_bresp = bvalid_ ? b_beat_.resp : 0;
  top_->axi_bid = bvalid_ ? b_beat_.id : 0;
}

// the interconnect is reset with the island, so a reset drops every open transaction
void AxiSlave::sample(uint64_t cycle, bool in_reset, bool check_quiet) {
  Vcw_dcls_top *t = top_;

  if (in_reset) {
    static bool reported = false;
    if (check_quiet && (t->axi_awvalid || t->axi_wvalid || t->axi_arvalid || t->axi_rready || t->axi_bready) && !reported) {
      fail("axi: valid or ready driven during reset at cycle %lu", cycle);
      reported = true;
    }
    aw_wait_ = w_wait_ = ar_wait_ = false;
    aw_queue_.clear();
    w_queue_.clear();
    r_queue_.clear();
    b_queue_.clear();
    rvalid_ = bvalid_ = false;
    reads_open_ = writes_open_ = 0;
    awready_ = wready_ = arready_ = false;
    return;
  }

  // constant fields, lockstep id 0, data accesses
  if (t->axi_awlen || t->axi_awburst != 1 || t->axi_awlock || t->axi_awcache || t->axi_awqos || t->axi_awid ||
      (t->axi_awprot & 6) || !t->axi_wlast || t->axi_arlen || t->axi_arburst != 1 || t->axi_arlock ||
      t->axi_arcache || t->axi_arqos || t->axi_arid || (t->axi_arprot & 6)) {
    static bool reported = false;
    if (!reported) fail("axi: a constant field left its value at cycle %lu", cycle);
    reported = true;
  }

  // a write raises both valids together, and each ready side stays up until its response
  if (t->axi_awvalid && !aw_wait_ && !t->axi_wvalid && !w_wait_)
    fail("axi: AWVALID rose without WVALID at cycle %lu", cycle);
  if ((t->axi_arvalid || reads_open_) && !t->axi_rready) fail("axi: RREADY low while a read is open at cycle %lu", cycle);
  if ((t->axi_awvalid || writes_open_) && !t->axi_bready)
    fail("axi: BREADY low while a write is open at cycle %lu", cycle);

  // write address
  uint64_t aw_payload = (uint64_t(t->axi_awaddr) << 16) | (uint64_t(t->axi_awsize) << 12) |
                        (uint64_t(t->axi_awlen) << 4) | t->axi_awburst;
  if (aw_wait_ && (!t->axi_awvalid || aw_payload != aw_hold_))
    fail("axi: AW changed or dropped before ready at cycle %lu", cycle);
  if (t->axi_awvalid && !aw_wait_ && on_request) on_request(true, t->axi_awaddr, t->axi_awsize, t->axi_awprot, cycle);
  if (t->axi_awvalid) {
    if (t->axi_awlen != 0 || t->axi_awburst != 1 || t->axi_awsize > 3 || t->axi_awlock)
      fail("axi: AW len %u burst %u size %u lock %u at cycle %lu", t->axi_awlen, t->axi_awburst, t->axi_awsize,
           t->axi_awlock, cycle);
    if (t->axi_awaddr & ((1u << t->axi_awsize) - 1))
      fail("axi: misaligned AW address 0x%08x size %u", t->axi_awaddr, t->axi_awsize);
  }
  if (t->axi_awvalid && awready_) {
    aw_queue_.push_back({true, t->axi_awaddr, t->axi_awsize, t->axi_awid, 0, 0});
    writes_open_++;
    aw_wait_ = false;
  } else {
    aw_wait_ = t->axi_awvalid;
    aw_hold_ = aw_payload;
  }

  // write data
  if (w_wait_ && (!t->axi_wvalid || t->axi_wdata != w_hold_ || t->axi_wstrb != w_strb_hold_))
    fail("axi: W changed or dropped before ready at cycle %lu", cycle);
  if (t->axi_wvalid && !t->axi_wlast) fail("axi: W without WLAST at cycle %lu", cycle);
  if (t->axi_wvalid && wready_) {
    w_queue_.push_back({t->axi_wdata, t->axi_wstrb});
    w_wait_ = false;
  } else {
    w_wait_ = t->axi_wvalid;
    w_hold_ = t->axi_wdata;
    w_strb_hold_ = t->axi_wstrb;
  }

  // perform a write once address and data are both in
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    Pending p = aw_queue_.front();
    aw_queue_.pop_front();
    p.wdata = w_queue_.front().first;
    p.strb = w_queue_.front().second;
    w_queue_.pop_front();
    if (p.strb != lane_strobe(p.addr, p.size))
      fail("axi: write strobe 0x%02x does not match address 0x%08x size %d", p.strb, p.addr, p.size);
    int resp = device_write(p.addr, p.size, p.wdata, p.strb);
    uint64_t value = (p.wdata >> (8 * (p.addr & 7))) & size_mask(p.size);
    log_.push_back({cycle, true, p.addr, p.size, value, resp});
    b_queue_.push_back({0, resp, p.id, cycle + 1 + latency_roll(p.addr)});
  }

  // read address
  uint64_t ar_payload = (uint64_t(t->axi_araddr) << 16) | (uint64_t(t->axi_arsize) << 12) |
                        (uint64_t(t->axi_arlen) << 4) | t->axi_arburst;
  if (ar_wait_ && (!t->axi_arvalid || ar_payload != ar_hold_))
    fail("axi: AR changed or dropped before ready at cycle %lu", cycle);
  if (t->axi_arvalid && !ar_wait_ && on_request) on_request(false, t->axi_araddr, t->axi_arsize, t->axi_arprot, cycle);
  if (t->axi_arvalid) {
    if (t->axi_arlen != 0 || t->axi_arburst != 1 || t->axi_arsize > 3 || t->axi_arlock)
      fail("axi: AR len %u burst %u size %u lock %u at cycle %lu", t->axi_arlen, t->axi_arburst, t->axi_arsize,
           t->axi_arlock, cycle);
    if (t->axi_araddr & ((1u << t->axi_arsize) - 1))
      fail("axi: misaligned AR address 0x%08x size %u", t->axi_araddr, t->axi_arsize);
  }
  if (t->axi_arvalid && arready_) {
    int resp = 0;
    uint32_t addr = t->axi_araddr;
    uint64_t word = device_read(addr, resp);
    uint64_t value = (word >> (8 * (addr & 7))) & size_mask(t->axi_arsize);
    log_.push_back({cycle, false, addr, int(t->axi_arsize), value, resp});
    r_queue_.push_back({word, resp, t->axi_arid, cycle + 1 + latency_roll(addr)});
    reads_open_++;
    ar_wait_ = false;
  } else {
    ar_wait_ = t->axi_arvalid;
    ar_hold_ = ar_payload;
  }

  // responses are held until accepted
  if (rvalid_ && t->axi_rready) {
    rvalid_ = false;
    reads_open_--;
  }
  if (!rvalid_ && !r_queue_.empty() && r_queue_.front().due <= cycle) {
    r_beat_ = r_queue_.front();
    r_queue_.pop_front();
    rvalid_ = true;
  }
  if (bvalid_ && t->axi_bready) {
    bvalid_ = false;
    writes_open_--;
  }
  if (!bvalid_ && !b_queue_.empty() && b_queue_.front().due <= cycle) {
    b_beat_ = b_queue_.front();
    b_queue_.pop_front();
    bvalid_ = true;
  }

  awready_ = ready_roll();
  wready_ = ready_roll();
  arready_ = ready_roll();
}

void AxiSlave::write_log(const std::string &path) const {
  FILE *out = fopen(path.c_str(), "w");
  if (!out) return;
  for (const AxiAccess &a : log_)
    fprintf(out, "%lu %c 0x%08x %d 0x%lx %s\n", a.cycle, a.write ? 'W' : 'R', a.addr, 1 << a.size, a.data,
            resp_name(a.resp));
  fclose(out);
}

// expected lines: R|W address bytes [data|-] [OKAY|SLVERR|DECERR] [*count]
// a line "per-address" checks the order only among accesses to the same address
bool AxiSlave::check_expected(const std::string &path) const {
  std::ifstream in(path);
  if (!in) {
    fail("axi: cannot read expected access list %s", path.c_str());
    return false;
  }
  struct Expected {
    bool write;
    uint32_t addr;
    int bytes;
    std::string data, resp;
  };
  std::vector<Expected> expected;
  bool per_address = false;
  std::string line;
  int line_number = 0;
  while (std::getline(in, line)) {
    line_number++;
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream fields(line);
    std::vector<std::string> tokens;
    for (std::string token; fields >> token;) tokens.push_back(token);
    if (tokens.empty()) continue;
    if (tokens.size() == 1 && tokens[0] == "per-address") {
      per_address = true;
      continue;
    }
    uint64_t repeat = 1;
    if (tokens.back()[0] == '*') {
      repeat = parse_number(tokens.back().substr(1));
      tokens.pop_back();
    }
    if (tokens.size() < 3 || tokens.size() > 5 || (tokens[0] != "R" && tokens[0] != "W")) {
      fail("axi: %s:%d unparsed line", path.c_str(), line_number);
      return false;
    }
    Expected entry{tokens[0] == "W", uint32_t(parse_number(tokens[1])), int(parse_number(tokens[2])),
                   tokens.size() > 3 ? tokens[3] : "-", tokens.size() > 4 ? tokens[4] : "OKAY"};
    for (uint64_t i = 0; i < repeat; i++) expected.push_back(entry);
  }

  // per-address order compares the subsequences of each address
  std::map<uint32_t, std::vector<size_t>> seen, wanted;
  for (size_t i = 0; i < log_.size(); i++) seen[per_address ? log_[i].addr : 0].push_back(i);
  for (size_t i = 0; i < expected.size(); i++) wanted[per_address ? expected[i].addr : 0].push_back(i);
  bool ok = true;
  for (const auto &stream : seen)
    if (!wanted.count(stream.first)) {
      const AxiAccess &a = log_[stream.second[0]];
      fail("axi: unexpected access %c 0x%08x at cycle %lu", a.write ? 'W' : 'R', a.addr, a.cycle);
      ok = false;
    }
  for (const auto &stream : wanted) {
    const std::vector<size_t> &want = stream.second;
    const std::vector<size_t> &have = seen[stream.first];
    for (size_t k = 0; k < want.size(); k++) {
      const Expected &e = expected[want[k]];
      if (k >= have.size()) {
        fail("axi: expected access %s 0x%08x number %zu never happened (%zu seen)", e.write ? "W" : "R", e.addr, k,
             have.size());
        ok = false;
        break;
      }
      const AxiAccess &a = log_[have[k]];
      bool match = a.write == e.write && a.addr == e.addr && (1 << a.size) == e.bytes &&
                   (e.data == "-" || a.data == parse_number(e.data)) && e.resp == resp_name(a.resp);
      if (!match) {
        fail("axi: access %zu is %c 0x%08x %d 0x%lx %s at cycle %lu, expected %s 0x%08x %d %s %s", have[k],
             a.write ? 'W' : 'R', a.addr, 1 << a.size, a.data, resp_name(a.resp), a.cycle, e.write ? "W" : "R",
             e.addr, e.bytes, e.data.c_str(), e.resp.c_str());
        ok = false;
        break;
      }
    }
    if (ok && have.size() > want.size()) {
      const AxiAccess &a = log_[have[want.size()]];
      fail("axi: %zu accesses more than expected, first extra %c 0x%08x at cycle %lu", have.size() - want.size(),
           a.write ? 'W' : 'R', a.addr, a.cycle);
      ok = false;
    }
  }
  return ok;
}
