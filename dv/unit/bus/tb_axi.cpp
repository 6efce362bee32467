#include <deque>
#include <memory>

#include "Vcw_axi_master.h"
#include "bus_tb.h"

namespace {

const int kPorts = 2;

struct Access {
  uint32_t addr = 0;
  int size = 0;
  bool write = false;
  uint64_t wdata = 0;
  bool priv = false;
};

// what the slave returns for one transaction
struct Reply {
  uint64_t due = 0;
  int id = 0;
  bool write = false;
  uint64_t rdata = 0;
  int resp = 0;
  uint32_t addr = 0;
};

uint64_t lane_data(const Access& a) { return a.wdata << (8 * (a.addr & 7)); }

uint32_t lane_strobe(const Access& a) {
  uint32_t mask = (1u << (1u << a.size)) - 1u;
  return (mask << (a.addr & 7)) & 0xFF;
}

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcw_axi_master> dut;
  TestLog* log;
  std::mt19937 rng;
  uint64_t cycle = 0;

  // per port: the presented access and the reply it must receive
  bool presenting[kPorts] = {false, false};
  bool waiting[kPorts] = {false, false};
  Access current[kPorts];
  Reply expected[kPorts];
  int completed[kPorts] = {0, 0};
  bool port_enabled[kPorts] = {true, true};

  // slave side
  bool aw_seen = false;
  int write_port = 0;
  bool w_seen = false;
  uint32_t aw_addr = 0;
  int aw_id = 0;
  std::deque<Reply> replies;
  int ready_percent = 60;
  int max_latency = 6;
  bool errors = true;
  bool quiesce = false;
  int faults = 0;
  uint32_t fault_addr_expected = 0;
  bool fault_expected_next = false;
  // in lockstep every response belongs to port 0, whatever id the slave returns
  bool lockstep = false;
  int reply_id = -1;

  Bench(TestLog* test_log, uint32_t seed) : log(test_log), rng(seed) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->fatalOnError(false);
    dut.reset(new Vcw_axi_master(context.get()));
    dut->rst_n = 1;
    dut->clk = 0;
    dut->eval();
  }

  ~Bench() { dut->final(); }

  uint32_t rand(uint32_t n) { return n ? rng() % n : 0; }
  bool chance(int percent) { return int(rand(100)) < percent; }

  Access random_access() {
    Access a;
    a.size = rand(4);
    a.addr = (0x10000000u + rand(0x100000)) & ~((1u << a.size) - 1u);
    a.write = rand(2);
    uint64_t data = (uint64_t(rng()) << 32) | rng();
    a.wdata = a.write ? (a.size == 3 ? data : data & ((1ull << (8 << a.size)) - 1)) : 0;
    a.priv = rand(2);
    return a;
  }

  void drive_ports() {
    for (int p = 0; p < kPorts; p++) {
      if (!presenting[p] && !waiting[p] && port_enabled[p] && chance(40)) {
        current[p] = random_access();
        presenting[p] = true;
      }
    }
    dut->mst0_req_valid = presenting[0];
    dut->mst0_req_addr = current[0].addr;
    dut->mst0_req_size = current[0].size;
    dut->mst0_req_write = current[0].write;
    dut->mst0_req_wdata = current[0].wdata;
    dut->mst0_req_priv = current[0].priv;
    dut->mst1_req_valid = presenting[1];
    dut->mst1_req_addr = current[1].addr;
    dut->mst1_req_size = current[1].size;
    dut->mst1_req_write = current[1].write;
    dut->mst1_req_wdata = current[1].wdata;
    dut->mst1_req_priv = current[1].priv;
    dut->mst_quiesce = quiesce;
  }

  void drive_slave() {
    dut->axi_awready = chance(ready_percent);
    dut->axi_wready = chance(ready_percent);
    dut->axi_arready = chance(ready_percent);
    dut->axi_bvalid = 0;
    dut->axi_rvalid = 0;
    dut->axi_bid = 0;
    dut->axi_rid = 0;
    dut->axi_bresp = 0;
    dut->axi_rresp = 0;
    dut->axi_rdata = 0;
    dut->axi_rlast = 0;
    // any due reply may go next, so the two ids can complete out of order
    for (size_t i = 0; i < replies.size(); i++) {
      const Reply& r = replies[i];
      if (r.due > cycle) continue;
      if (r.write && !dut->axi_bvalid) {
        dut->axi_bvalid = 1;
        dut->axi_bid = r.id;
        dut->axi_bresp = r.resp;
      } else if (!r.write && !dut->axi_rvalid) {
        dut->axi_rvalid = 1;
        dut->axi_rid = r.id;
        dut->axi_rresp = r.resp;
        dut->axi_rdata = r.rdata;
        dut->axi_rlast = 1;
      }
    }
  }

  Reply make_reply(int id, bool write, uint32_t addr) {
    Reply r;
    r.due = cycle + 1 + rand(max_latency);
    r.id = reply_id >= 0 ? reply_id : id;
    r.write = write;
    r.addr = addr;
    r.rdata = write ? 0 : ((uint64_t(rng()) << 32) | rng());
    r.resp = errors && chance(15) ? (chance(50) ? 2 : 3) : 0;
    return r;
  }

  int port_of(int id) { return (!lockstep && id == 1) ? 1 : 0; }

  void check_channels() {
    // request acceptance
    bool ready[kPorts] = {bool(dut->mst0_req_ready), bool(dut->mst1_req_ready)};
    for (int p = 0; p < kPorts; p++) {
      if (presenting[p] && ready[p]) {
        log->check(!quiesce, "cycle %lu port %d accepted under quiesce", cycle, p);
        presenting[p] = false;
        waiting[p] = true;
        if (current[p].write) write_port = p;
      }
    }

    // write address and data must describe the accepted write of their id
    if (dut->axi_awvalid && dut->axi_awready) {
      int p = port_of(dut->axi_awid);
      const Access& a = current[p];
      log->check(waiting[p] && a.write, "cycle %lu unexpected aw for port %d", cycle, p);
      log->check(dut->axi_awaddr == a.addr && dut->axi_awsize == a.size && dut->axi_awlen == 0 &&
                     dut->axi_awburst == 1 && dut->axi_awprot == (a.priv ? 1 : 0) &&
                     dut->axi_awcache == 0 && dut->axi_awqos == 0 && dut->axi_awlock == 0,
                 "cycle %lu aw payload %08x/%d", cycle, dut->axi_awaddr, dut->axi_awsize);
      aw_seen = true;
      aw_id = dut->axi_awid;
      aw_addr = dut->axi_awaddr;
    }
    if (dut->axi_wvalid && dut->axi_wready) {
      int p = write_port;
      const Access& a = current[p];
      log->check(dut->axi_wdata == lane_data(a) && dut->axi_wstrb == lane_strobe(a) &&
                     dut->axi_wlast == 1,
                 "cycle %lu w payload %016lx/%02x expected %016lx/%02x", cycle, dut->axi_wdata,
                 dut->axi_wstrb, lane_data(a), lane_strobe(a));
      w_seen = true;
    }
    if (aw_seen && w_seen) {
      replies.push_back(make_reply(aw_id, true, aw_addr));
      aw_seen = false;
      w_seen = false;
    }
    if (dut->axi_arvalid && dut->axi_arready) {
      int p = port_of(dut->axi_arid);
      const Access& a = current[p];
      log->check(waiting[p] && !a.write, "cycle %lu unexpected ar for port %d", cycle, p);
      log->check(dut->axi_araddr == a.addr && dut->axi_arsize == a.size && dut->axi_arlen == 0 &&
                     dut->axi_arburst == 1 && dut->axi_arprot == (a.priv ? 1 : 0),
                 "cycle %lu ar payload", cycle);
      replies.push_back(make_reply(dut->axi_arid, false, dut->axi_araddr));
    }

    // responses leave the slave and become the expected port response next cycle
    std::deque<Reply> left;
    for (const Reply& r : replies) {
      bool fired = r.write ? (dut->axi_bvalid && dut->axi_bready && dut->axi_bid == r.id)
                           : (dut->axi_rvalid && dut->axi_rready && dut->axi_rid == r.id);
      if (fired) {
        expected[port_of(r.id)] = r;
      } else {
        left.push_back(r);
      }
    }
    replies.swap(left);
  }

  void check_responses() {
    bool valid[kPorts] = {bool(dut->mst0_rsp_valid), bool(dut->mst1_rsp_valid)};
    uint64_t rdata[kPorts] = {dut->mst0_rsp_rdata, dut->mst1_rsp_rdata};
    bool err[kPorts] = {bool(dut->mst0_rsp_err), bool(dut->mst1_rsp_err)};
    for (int p = 0; p < kPorts; p++) {
      if (!valid[p]) continue;
      const Reply& r = expected[p];
      log->check(waiting[p], "cycle %lu response on idle port %d", cycle, p);
      log->check(rdata[p] == r.rdata && err[p] == (r.resp >= 2),
                 "cycle %lu port %d response %016lx/%d expected %016lx/%d", cycle, p, rdata[p],
                 err[p], r.rdata, r.resp >= 2);
      waiting[p] = false;
      completed[p]++;
    }
    if (fault_expected_next) {
      log->check(dut->mst_fault_err && dut->mst_fault_addr == fault_addr_expected,
                 "cycle %lu fault report %d/%08x expected %08x", cycle, dut->mst_fault_err,
                 dut->mst_fault_addr, fault_addr_expected);
    } else {
      log->check(!dut->mst_fault_err, "cycle %lu unexpected fault report", cycle);
    }
    if (dut->mst_fault_err) faults++;
  }

  void tick() {
    dut->clk = 0;
    drive_ports();
    drive_slave();
    dut->eval();
    check_responses();
    // error expected next cycle when an error response is taken now
    fault_expected_next = false;
    if (dut->axi_bvalid && dut->axi_bready && dut->axi_bresp >= 2) {
      fault_expected_next = true;
      fault_addr_expected = current[port_of(dut->axi_bid)].addr;
    }
    if (dut->axi_rvalid && dut->axi_rready && dut->axi_rresp >= 2) {
      if (!fault_expected_next || port_of(dut->axi_rid) == 0)
        fault_addr_expected = current[port_of(dut->axi_rid)].addr;
      fault_expected_next = true;
    }
    check_channels();
    dut->clk = 1;
    dut->eval();
    sva_check(context.get(), log, cycle);
    context->timeInc(1);
    cycle++;
  }

  void reset() {
    dut->rst_n = 0;
    for (int i = 0; i < 3; i++) {
      dut->clk = 0;
      dut->eval();
      log->check(!dut->axi_awvalid && !dut->axi_wvalid && !dut->axi_arvalid && !dut->axi_bready &&
                     !dut->axi_rready,
                 "valid or ready during reset");
      dut->clk = 1;
      dut->eval();
      sva_check(context.get(), log, cycle);
      cycle++;
    }
    for (int p = 0; p < kPorts; p++) {
      presenting[p] = false;
      waiting[p] = false;
    }
    replies.clear();
    aw_seen = false;
    w_seen = false;
    fault_expected_next = false;
    dut->rst_n = 1;
  }
};

void test_random(TestLog& log, uint32_t seed, int ready, int latency, bool split) {
  log.begin("random_seed_" + std::to_string(seed) + "_ready_" + std::to_string(ready) +
            (split ? "_split" : "_single"));
  Bench b(&log, seed);
  b.ready_percent = ready;
  b.max_latency = latency;
  b.port_enabled[1] = split;
  b.reset();
  for (int i = 0; i < 20000; i++) b.tick();
  b.port_enabled[0] = false;
  b.port_enabled[1] = false;
  for (int i = 0; i < 200; i++) b.tick();
  log.check(!b.waiting[0] && !b.waiting[1] && !b.presenting[0] && !b.presenting[1],
            "transactions left open");
  log.check(b.completed[0] > 500 && (!split || b.completed[1] > 500), "completed %d and %d",
            b.completed[0], b.completed[1]);
  std::printf("  port 0 %d, port 1 %d, error reports %d\n", b.completed[0], b.completed[1],
              b.faults);
  log.end();
}

void test_lockstep_response_id(TestLog& log, uint32_t seed) {
  log.begin("lockstep_response_id_ignored");
  Bench b(&log, seed);
  b.port_enabled[1] = false;
  b.lockstep = true;
  b.reset();
  for (int id : {1, 5, 15, 0, 1}) {
    b.reply_id = id;
    int before = b.completed[0];
    for (int i = 0; i < 400; i++) b.tick();
    log.check(b.completed[0] - before > 20, "response id %d: %d transactions completed", id,
              b.completed[0] - before);
  }
  b.port_enabled[0] = false;
  for (int i = 0; i < 100; i++) b.tick();
  log.check(!b.waiting[0] && !b.presenting[0], "transaction left open");
  log.end();
}

void test_quiesce(TestLog& log, uint32_t seed) {
  log.begin("quiesce");
  Bench b(&log, seed);
  b.reset();
  b.max_latency = 20;
  for (int i = 0; i < 200; i++) b.tick();
  b.quiesce = true;
  int done[kPorts] = {b.completed[0], b.completed[1]};
  for (int i = 0; i < 300; i++) b.tick();
  // outstanding ones finish, nothing new starts
  log.check(!b.waiting[0] && !b.waiting[1], "outstanding transaction not completed under quiesce");
  log.check(b.completed[0] - done[0] <= 1 && b.completed[1] - done[1] <= 1,
            "new transactions under quiesce");
  log.end();
}

void test_reset_mid_traffic(TestLog& log, uint32_t seed) {
  log.begin("reset_mid_traffic");
  Bench b(&log, seed);
  b.reset();
  for (int round = 0; round < 5; round++) {
    for (int i = 0; i < 100 + int(b.rand(50)); i++) b.tick();
    b.reset();
  }
  int before = b.completed[0];
  for (int i = 0; i < 500; i++) b.tick();
  log.check(b.completed[0] > before, "no traffic after reset");
  log.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_from_args(argc, argv, 1);
  TestLog log;
  test_random(log, seed * 10 + 1, 100, 1, false);
  test_random(log, seed * 10 + 2, 60, 6, true);
  test_random(log, seed * 10 + 3, 25, 12, true);
  test_lockstep_response_id(log, seed);
  test_quiesce(log, seed);
  test_reset_mid_traffic(log, seed);
  return log.finish("tb_axi");
}
