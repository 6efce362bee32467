#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcw_axi_master.h"
#include "verilated.h"

namespace {

constexpr int kPorts = 2;

struct Access {
  uint32_t addr = 0;
  int size = 3;
  bool write = false;
  uint64_t wdata = 0;
  bool priv = true;
};

// a transaction as the slave sees it
struct Transaction {
  int id = 0;
  bool write = false;
  uint32_t addr = 0;
  uint64_t wdata = 0;
  uint32_t wstrb = 0;
  uint64_t due = 0;
  uint64_t rdata = 0;
  int resp = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, bool split) : context_(new VerilatedContext), rng_(seed), split_(split) {
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    context_->fatalOnError(false);
    dut_.reset(new Vcw_axi_master(context_.get()));
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->mst_quiesce = 0;
    idle();
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  int errors = 0;
  int ready_percent = 60;
  int max_latency = 8;
  bool reverse = false;
  // both ports present together, as two cores reaching the device in one cycle
  bool together = false;
  int conflicts[2] = {0, 0};
  int completed[kPorts] = {0, 0};
  int out_of_order = 0;
  // every write in the order the slave took its address, as port numbers
  std::vector<int> write_order;
  uint64_t memory = 0;
  // a port whose gate has timed out, and a slave that never accepts a channel
  bool stale[kPorts] = {false, false};
  bool hold_read = false;
  bool hold_write_data = false;
  int refused[kPorts] = {0, 0};

  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (errors < 10) {
      std::printf("ERROR cycle %llu: ", static_cast<unsigned long long>(cycle_));
      std::printf(format, args...);
      std::printf("\n");
    }
    ++errors;
  }

  void reset() {
    dut_->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    dut_->rst_n = 1;
    for (int p = 0; p < kPorts; ++p) {
      presenting_[p] = false;
      waiting_[p] = false;
      address_open_[p] = false;
    }
    slave_.clear();
    aw_pending_.clear();
    w_pending_.clear();
    last_winner_[0] = last_winner_[1] = 1;
  }

  // queue an access on a port, presented once the previous one has completed
  void push(int port, const Access& access) { queue_[port].push_back(access); }
  bool idle_ports() const {
    for (int p = 0; p < kPorts; ++p)
      if (presenting_[p] || waiting_[p] || !queue_[p].empty()) return false;
    return slave_.empty();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  void run_until_idle(int limit) {
    int guard = 0;
    while (!idle_ports() && guard++ < limit) tick();
    if (!idle_ports()) fail("traffic did not finish");
  }

  void tick() {
    dut_->clk = 0;
    present();
    drive_slave();
    dut_->eval();
    if (dut_->rst_n) check();
    dut_->clk = 1;
    dut_->eval();
    if (context_->gotError()) {
      fail("assertion failed");
      context_->gotError(false);
    }
    context_->timeInc(1);
    ++cycle_;
  }

 private:
  void idle() {
    dut_->mst0_req_valid = 0;
    dut_->mst1_req_valid = 0;
    dut_->axi_awready = 0;
    dut_->axi_wready = 0;
    dut_->axi_arready = 0;
    dut_->axi_bvalid = 0;
    dut_->axi_rvalid = 0;
  }

  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  void present() {
    const bool both_idle = !presenting_[0] && !waiting_[0] && !presenting_[1] && !waiting_[1] && !queue_[0].empty() &&
        !queue_[1].empty();
    for (int p = 0; p < kPorts; ++p) {
      if (together && !both_idle) continue;
      if (!presenting_[p] && !waiting_[p] && !queue_[p].empty()) {
        current_[p] = queue_[p].front();
        queue_[p].pop_front();
        presenting_[p] = true;
      }
    }
    dut_->mst0_req_valid = presenting_[0];
    dut_->mst0_req_addr = current_[0].addr;
    dut_->mst0_req_size = current_[0].size;
    dut_->mst0_req_write = current_[0].write;
    dut_->mst0_req_wdata = current_[0].wdata;
    dut_->mst0_req_priv = current_[0].priv;
    dut_->mst1_req_valid = presenting_[1];
    dut_->mst1_req_addr = current_[1].addr;
    dut_->mst1_req_size = current_[1].size;
    dut_->mst1_req_write = current_[1].write;
    dut_->mst1_req_wdata = current_[1].wdata;
    dut_->mst1_req_priv = current_[1].priv;
    dut_->mst0_stale = stale[0];
    dut_->mst1_stale = stale[1];
  }

  // responses may leave in any order between the two ids, in order within one id
  void drive_slave() {
    dut_->axi_awready = chance(ready_percent);
    dut_->axi_wready = !hold_write_data && chance(ready_percent);
    dut_->axi_arready = !hold_read && chance(ready_percent);
    dut_->axi_bvalid = 0;
    dut_->axi_rvalid = 0;
    dut_->axi_bid = 0;
    dut_->axi_rid = 0;
    dut_->axi_bresp = 0;
    dut_->axi_rresp = 0;
    dut_->axi_rdata = 0;
    dut_->axi_rlast = 0;
    b_index_ = r_index_ = -1;
    const int count = static_cast<int>(slave_.size());
    for (int k = 0; k < count; ++k) {
      const int i = reverse ? count - 1 - k : k;
      const Transaction& t = slave_[i];
      if (t.due > cycle_) continue;
      if (t.write && b_index_ < 0) {
        b_index_ = i;
        dut_->axi_bvalid = 1;
        dut_->axi_bid = t.id;
        dut_->axi_bresp = t.resp;
      } else if (!t.write && r_index_ < 0) {
        r_index_ = i;
        dut_->axi_rvalid = 1;
        dut_->axi_rid = t.id;
        dut_->axi_rresp = t.resp;
        dut_->axi_rdata = t.rdata;
        dut_->axi_rlast = 1;
      }
    }
  }

  // the port each id answers to, in split mode by id
  int port_of_id(int id) const { return split_ ? id : 0; }

  void check() {
    const bool ready[kPorts] = {bool(dut_->mst0_req_ready), bool(dut_->mst1_req_ready)};
    const bool channel_free[2] = {!dut_->axi_arvalid, !dut_->axi_awvalid && !dut_->axi_wvalid};

    // arbitration, from the port side: a free channel wanted by both ports in one cycle goes to one of
    // them, port 0 first after reset, then alternating per channel
    bool want[kPorts];
    for (int p = 0; p < kPorts; ++p) {
      want[p] = presenting_[p] && !waiting_[p] && channel_free[current_[p].write ? 1 : 0] && (p == 0 || split_);
      if (ready[p] && !want[p]) fail("port %d granted while it cannot issue", p);
      if (ready[p] && !presenting_[p]) fail("port %d ready without a request", p);
    }
    if (want[0] && want[1] && current_[0].write == current_[1].write) {
      const int channel = current_[0].write ? 1 : 0;
      ++conflicts[channel];
      if (ready[0] == ready[1]) fail("%s conflict granted %d and %d", channel ? "write" : "read", ready[0], ready[1]);
      const int winner = ready[1] ? 1 : 0;
      if (winner == last_winner_[channel]) fail("%s conflict won by port %d twice in a row", channel ? "write" : "read", winner);
      last_winner_[channel] = winner;
    } else {
      for (int p = 0; p < kPorts; ++p)
        if (want[p] && !ready[p]) fail("port %d not granted a free channel", p);
    }

    // a request behind the other port's timed-out transfer on its channel is refused, and its
    // gate withdraws it
    const bool blocked[kPorts] = {bool(dut_->mst0_req_blocked), bool(dut_->mst1_req_blocked)};
    for (int p = 0; p < kPorts; ++p) {
      const int q = 1 - p;
      const bool stuck = presenting_[p] && (split_ || p == 0) && stale[q] && address_open_[q] &&
                         current_[q].write == current_[p].write;
      if (blocked[p] != stuck) fail("port %d blocked %d, expected %d", p, blocked[p], stuck);
      if (blocked[p] && ready[p]) fail("port %d granted and blocked", p);
      if (blocked[p]) {
        presenting_[p] = false;
        ++refused[p];
      }
    }

    // responses of the previous cycle reach the ports now
    const bool rsp_valid[kPorts] = {bool(dut_->mst0_rsp_valid), bool(dut_->mst1_rsp_valid)};
    const uint64_t rsp_rdata[kPorts] = {dut_->mst0_rsp_rdata, dut_->mst1_rsp_rdata};
    const bool rsp_err[kPorts] = {bool(dut_->mst0_rsp_err), bool(dut_->mst1_rsp_err)};
    for (int p = 0; p < kPorts; ++p) {
      if (rsp_valid[p] != expect_rsp_[p]) fail("port %d response valid %d, expected %d", p, rsp_valid[p], expect_rsp_[p]);
      if (rsp_valid[p] && expect_rsp_[p]) {
        if (!expect_[p].write && rsp_rdata[p] != expect_[p].rdata)
          fail("port %d read data %016llx, expected %016llx", p, static_cast<unsigned long long>(rsp_rdata[p]),
               static_cast<unsigned long long>(expect_[p].rdata));
        if (rsp_err[p] != (expect_[p].resp >= 2)) fail("port %d error %d, expected resp %d", p, rsp_err[p], expect_[p].resp);
        waiting_[p] = false;
        ++completed[p];
      }
      expect_rsp_[p] = false;
    }

    // acceptance
    for (int p = 0; p < kPorts; ++p) {
      if (presenting_[p] && ready[p]) {
        presenting_[p] = false;
        waiting_[p] = true;
        address_open_[p] = true;
        address_done_[p] = false;
        data_done_[p] = false;
      }
    }

    // address and data channels, with the id of the port that issued them
    if (dut_->axi_arvalid && dut_->axi_arready) {
      const int id = dut_->axi_arid;
      const int p = port_of_id(id);
      if (split_ ? id > 1 : id != 0) fail("arid %d", id);
      if (!waiting_[p] || current_[p].write || dut_->axi_araddr != current_[p].addr)
        fail("read address %08x with id %d does not match port %d", dut_->axi_araddr, id, p);
      address_open_[p] = false;
      Transaction t;
      t.id = id;
      t.addr = dut_->axi_araddr;
      t.due = cycle_ + 1 + rng_() % max_latency;
      t.rdata = (static_cast<uint64_t>(rng_()) << 32) ^ rng_() ^ (static_cast<uint64_t>(id) << 60);
      t.resp = chance(5) ? 2 : 0;
      slave_.push_back(t);
    }
    if (dut_->axi_awvalid && dut_->axi_awready) {
      const int id = dut_->axi_awid;
      if (split_ ? id > 1 : id != 0) fail("awid %d", id);
      aw_pending_.push_back(Transaction());
      aw_pending_.back().id = id;
      aw_pending_.back().write = true;
      aw_pending_.back().addr = dut_->axi_awaddr;
      write_order.push_back(port_of_id(id));
    }
    // one write at a time holds the write channels, so the data belong to the last write address
    if (dut_->axi_awvalid && dut_->axi_awready) address_done_[port_of_id(dut_->axi_awid)] = true;
    if (dut_->axi_wvalid && dut_->axi_wready) data_done_[port_of_id(dut_->axi_awid)] = true;
    for (int p = 0; p < kPorts; ++p)
      if (current_[p].write && address_done_[p] && data_done_[p]) address_open_[p] = false;
    if (dut_->axi_wvalid && dut_->axi_wready) {
      Transaction t;
      t.wdata = dut_->axi_wdata;
      t.wstrb = dut_->axi_wstrb;
      w_pending_.push_back(t);
    }
    while (!aw_pending_.empty() && !w_pending_.empty()) {
      Transaction t = aw_pending_.front();
      t.wdata = w_pending_.front().wdata;
      t.wstrb = w_pending_.front().wstrb;
      aw_pending_.pop_front();
      w_pending_.pop_front();
      const int p = port_of_id(t.id);
      if (!waiting_[p] || !current_[p].write || t.addr != current_[p].addr || t.wdata != current_[p].wdata)
        fail("write %08x/%016llx with id %d does not match port %d", t.addr, static_cast<unsigned long long>(t.wdata),
             t.id, p);
      t.due = cycle_ + 1 + rng_() % max_latency;
      t.resp = chance(5) ? 3 : 0;
      memory = t.wdata;
      slave_.push_back(t);
    }

    // response handshakes become port responses in the next cycle
    int first_open_id = -1;
    for (const Transaction& t : slave_) {
      first_open_id = t.id;
      break;
    }
    if (b_index_ >= 0 && dut_->axi_bready) {
      const Transaction t = slave_[b_index_];
      expect_rsp_[port_of_id(t.id)] = true;
      expect_[port_of_id(t.id)] = t;
      if (t.id != first_open_id) ++out_of_order;
    }
    if (r_index_ >= 0 && dut_->axi_rready) {
      const Transaction t = slave_[r_index_];
      expect_rsp_[port_of_id(t.id)] = true;
      expect_[port_of_id(t.id)] = t;
      if (t.id != first_open_id) ++out_of_order;
    }
    std::deque<Transaction> left;
    for (int i = 0; i < static_cast<int>(slave_.size()); ++i) {
      const bool b_done = i == b_index_ && dut_->axi_bready;
      const bool r_done = i == r_index_ && dut_->axi_rready;
      if (!b_done && !r_done) left.push_back(slave_[i]);
    }
    slave_.swap(left);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcw_axi_master> dut_;
  std::mt19937 rng_;
  bool split_;
  uint64_t cycle_ = 0;
  std::deque<Access> queue_[kPorts];
  Access current_[kPorts];
  bool presenting_[kPorts] = {false, false};
  bool waiting_[kPorts] = {false, false};
  bool expect_rsp_[kPorts] = {false, false};
  bool address_open_[kPorts] = {false, false};
  bool address_done_[kPorts] = {false, false};
  bool data_done_[kPorts] = {false, false};
  Transaction expect_[kPorts];
  std::deque<Transaction> slave_;
  std::deque<Transaction> aw_pending_;
  std::deque<Transaction> w_pending_;
  int b_index_ = -1;
  int r_index_ = -1;
  int last_winner_[2] = {1, 1};
};

Access make(uint32_t addr, bool write, uint64_t wdata) {
  Access access;
  access.addr = addr;
  access.write = write;
  access.wdata = wdata;
  return access;
}

int report(const char* name, const Bench& bench, bool ok) {
  const bool pass = ok && bench.errors == 0;
  std::printf("%s %s: conflicts read %d write %d, completed %d and %d, out of order %d\n", pass ? "PASS" : "FAIL", name,
              bench.conflicts[0], bench.conflicts[1], bench.completed[0], bench.completed[1], bench.out_of_order);
  return pass ? 0 : 1;
}

// both cores read one device register over and over, each response must reach its own core
int test_same_read(uint64_t seed) {
  Bench bench(seed, true);
  bench.reset();
  bench.ready_percent = 50;
  bench.together = true;
  for (int i = 0; i < 400; ++i)
    for (int p = 0; p < kPorts; ++p) bench.push(p, make(0x10000100u, false, 0));
  bench.run_until_idle(200000);
  return report("same_address_read", bench, bench.conflicts[0] == 400 && bench.out_of_order > 20 &&
                                                bench.completed[0] == 400 && bench.completed[1] == 400);
}

// both cores write one address; the address channel order is the order the device sees
int test_same_write(uint64_t seed) {
  Bench bench(seed, true);
  bench.reset();
  bench.ready_percent = 50;
  bench.together = true;
  for (int i = 0; i < 400; ++i)
    for (int p = 0; p < kPorts; ++p) bench.push(p, make(0x10000100u, true, (static_cast<uint64_t>(p) << 32) | i));
  bench.run_until_idle(200000);
  int alternations = 0;
  for (size_t i = 1; i < bench.write_order.size(); ++i)
    if (bench.write_order[i] != bench.write_order[i - 1]) ++alternations;
  std::printf("  %zu writes, %d changes of writer\n", bench.write_order.size(), alternations);
  // under conflict every pair of writes reaches the device in alternating order
  bool alternating = bench.write_order.size() == 800;
  for (size_t i = 2; i < bench.write_order.size(); i += 2)
    if (bench.write_order[i] == bench.write_order[i - 2]) alternating = false;
  return report("same_address_write", bench, alternating && bench.conflicts[1] == 400 && bench.completed[0] == 400 &&
                                                 bench.completed[1] == 400);
}

// one core reads while the other writes the same address; both channels run at once
int test_same_mixed(uint64_t seed) {
  Bench bench(seed, true);
  bench.reset();
  bench.ready_percent = 70;
  bench.together = true;
  std::mt19937 rng(static_cast<uint32_t>(seed));
  for (int i = 0; i < 600; ++i)
    for (int p = 0; p < kPorts; ++p) bench.push(p, make(0x10000100u, (rng() & 1) != 0, rng()));
  bench.run_until_idle(300000);
  return report("same_address_mixed", bench, bench.conflicts[0] > 100 && bench.conflicts[1] > 100);
}

// responses returned newest first, so the two ids always complete out of order
int test_reverse(uint64_t seed) {
  Bench bench(seed, true);
  bench.reset();
  bench.reverse = true;
  bench.max_latency = 20;
  std::mt19937 rng(static_cast<uint32_t>(seed));
  for (int i = 0; i < 300; ++i)
    for (int p = 0; p < kPorts; ++p) bench.push(p, make(0x20000000u + 8 * (rng() % 4), (rng() & 1) != 0, rng()));
  bench.run_until_idle(300000);
  return report("responses_by_id", bench, bench.out_of_order > 100);
}

// A slave that never accepts core 0's read address leaves it on the channel after core 0's gate
// has timed out. Core 1's reads are refused, whether already waiting or presented later, and its
// writes go out. Once the address is accepted, core 1's reads go out again. Then the same with
// core 1's write data left on the write channel.
int test_stuck_channel(uint64_t seed) {
  Bench bench(seed, true);
  bench.reset();
  bench.ready_percent = 100;
  bench.max_latency = 3;
  bool ok = true;

  bench.hold_read = true;
  bench.push(0, make(0x30000000u, false, 0));
  bench.run(3);
  bench.push(1, make(0x30000008u, false, 0));
  bench.run(10);
  ok = ok && bench.refused[1] == 0 && bench.completed[1] == 0;
  bench.stale[0] = true;
  bench.run(2);
  ok = ok && bench.refused[1] == 1;
  bench.push(1, make(0x30000010u, false, 0));
  bench.run(2);
  ok = ok && bench.refused[1] == 2;
  bench.push(1, make(0x30000018u, true, 0x55));
  bench.run(10);
  ok = ok && bench.refused[1] == 2 && bench.completed[1] == 1;

  // accepted, the channel is free again, and the late response reaches port 0
  bench.hold_read = false;
  bench.run(1);
  bench.push(1, make(0x30000020u, false, 0));
  bench.run(10);
  ok = ok && bench.refused[1] == 2 && bench.completed[1] == 2 && bench.completed[0] == 1;
  bench.stale[0] = false;

  bench.hold_write_data = true;
  bench.push(1, make(0x30000028u, true, 0x66));
  bench.run(3);
  bench.stale[1] = true;
  bench.push(0, make(0x30000030u, true, 0x77));
  bench.push(0, make(0x30000038u, false, 0));
  bench.run(10);
  ok = ok && bench.refused[0] == 1 && bench.completed[0] == 2;
  bench.hold_write_data = false;
  bench.run(1);
  bench.push(0, make(0x30000040u, true, 0x88));
  bench.run_until_idle(100);
  ok = ok && bench.refused[0] == 1 && bench.completed[0] == 3 && bench.completed[1] == 3;
  std::printf("  refused %d and %d\n", bench.refused[0], bench.refused[1]);
  return report("stuck_channel", bench, ok);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i)
    if (!std::strncmp(argv[i], "--seed=", 7)) seed = std::strtoull(argv[i] + 7, nullptr, 0);
  int failures = 0;
  failures += test_same_read(seed * 10 + 1);
  failures += test_same_write(seed * 10 + 2);
  failures += test_same_mixed(seed * 10 + 3);
  failures += test_reverse(seed * 10 + 4);
  failures += test_stuck_channel(seed * 10 + 5);
  std::printf("axi arbitration seed %llu: %s\n", static_cast<unsigned long long>(seed), failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
