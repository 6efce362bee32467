#include <deque>
#include <memory>
#include <vector>

#include "Vcw_gate.h"
#include "Vcw_gate___024root.h"
#include "bus_tb.h"
#include "gate_model.h"

using gate::Inputs;
using gate::Model;
using gate::Request;

namespace {

struct AxiReply {
  uint64_t due;
  uint64_t rdata;
  bool err;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcw_gate> dut;
  Model model;
  Inputs in;
  TestLog* log;
  uint64_t cycle = 0;
  std::mt19937 rng;

  // environment: register block and axi master stand-ins
  bool reg_reply_next = false;
  uint32_t reg_reply_data = 0;
  bool reg_reply_err = false;
  std::deque<AxiReply> axi_replies;
  int axi_latency = 3;
  bool axi_err_next = false;
  int axi_issued = 0;
  int reg_issued = 0;
  int responses = 0;
  int timeouts = 0;
  int mismatches = 0;
  bool random_ready = false;
  // the other core's timed-out transfer holds the channel at the master
  bool channel_stuck = false;

  // per-cycle view before the edge, for the wait tests
  std::vector<uint64_t> wait_cycles;
  uint64_t rsp_cycle = 0;
  uint64_t mst_rsp_cycle = 0;
  uint64_t timeout_cycle = 0;
  uint64_t rsp_rdata = 0;
  bool rsp_err = false;
  uint64_t first_issue_cycle = 0;
  uint64_t record_done_cycle = 0;

  Bench(TestLog* test_log, uint32_t seed) : log(test_log), rng(seed) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->fatalOnError(false);
    dut.reset(new Vcw_gate(context.get()));
    dut->rst_n = 1;
    dut->clk = 0;
    dut->eval();
  }

  ~Bench() { dut->final(); }

  uint32_t rand(uint32_t n) { return n ? rng() % n : 0; }

  void apply() {
    dut->rst_n = in.rst_n;
    dut->cfg_bus_timeout = in.timeout;
    dut->cfg_split = in.split;
    dut->cmp_armed = in.cmp_armed;
    dut->cmp_alarm = in.cmp_alarm;
    dut->gate_drop = in.drop;
    dut->dev_req_valid = in.req.valid;
    dut->dev_req_addr = in.req.valid ? in.req.addr : 0;
    dut->dev_req_size = in.req.valid ? in.req.size : 0;
    dut->dev_req_write = in.req.valid && in.req.write;
    dut->dev_req_wdata = in.req.valid ? in.req.wdata : 0;
    dut->dev_req_priv = in.req.valid && in.req.priv;
    dut->gate_ckpt_done = in.ckpt_done;
    dut->gate_ckpt_tag = in.ckpt_tag;
    dut->gate_replay_arm = in.replay_arm;
    dut->gate_replay_tag = in.replay_tag;
    dut->gate_rec_retire = in.rec_retire;
    dut->reg_req_ready = in.reg_req_ready;
    dut->reg_rsp_valid = in.reg_rsp_valid;
    dut->reg_rsp_rdata = in.reg_rsp_rdata;
    dut->reg_rsp_err = in.reg_rsp_err;
    dut->mst_req_ready = in.mst_req_ready;
    dut->mst_req_blocked = in.mst_req_blocked;
    dut->mst_rsp_valid = in.mst_rsp_valid;
    dut->mst_rsp_rdata = in.mst_rsp_rdata;
    dut->mst_rsp_err = in.mst_rsp_err;
  }

  // the response wait as the parent completes it from the gate's registered terms
  bool rsp_wait() const {
    bool compared = dut->gate_wait_split || (dut->gate_wait_due && dut->cmp_armed);
    bool drop = dut->gate_drop || (!dut->cfg_split && dut->cmp_alarm);
    bool ckpt = dut->gate_ckpt_taken || dut->gate_ckpt_done;
    return dut->dev_req_valid && (dut->gate_rsp_busy || (compared && !drop && ckpt));
  }

  void compare() {
    const gate::Outputs& e = model.out;
    log->check(dut->dev_rsp_valid == e.rsp_valid, "cycle %lu dev_rsp_valid %d expected %d", cycle,
               dut->dev_rsp_valid, e.rsp_valid);
    if (e.rsp_valid) {
      log->check(dut->dev_rsp_rdata == e.rsp_rdata && dut->dev_rsp_err == e.rsp_err,
                 "cycle %lu response %016lx/%d expected %016lx/%d", cycle, dut->dev_rsp_rdata,
                 dut->dev_rsp_err, e.rsp_rdata, e.rsp_err);
    }
    log->check(dut->reg_req_valid == e.reg_valid, "cycle %lu reg_req_valid %d expected %d", cycle,
               dut->reg_req_valid, e.reg_valid);
    if (e.reg_valid) {
      log->check(dut->reg_req_addr == e.reg_addr && dut->reg_req_write == e.reg_write &&
                     dut->reg_req_wdata == e.reg_wdata,
                 "cycle %lu register request payload", cycle);
    }
    log->check(dut->mst_req_valid == e.mst_valid, "cycle %lu mst_req_valid %d expected %d", cycle,
               dut->mst_req_valid, e.mst_valid);
    if (e.mst_valid) {
      log->check(dut->mst_req_addr == e.mst.addr && dut->mst_req_size == e.mst.size &&
                     dut->mst_req_write == e.mst.write && dut->mst_req_wdata == e.mst.wdata &&
                     dut->mst_req_priv == e.mst.priv,
                 "cycle %lu axi request payload %08x expected %08x", cycle, dut->mst_req_addr,
                 e.mst.addr);
    }
    log->check(dut->gate_timeout == e.timeout, "cycle %lu gate_timeout %d expected %d", cycle,
               dut->gate_timeout, e.timeout);
    if (e.timeout) {
      log->check(dut->gate_timeout_addr == e.timeout_addr, "cycle %lu timeout address", cycle);
    }
    log->check(dut->gate_replay_mismatch == e.mismatch, "cycle %lu replay_mismatch %d expected %d",
               cycle, dut->gate_replay_mismatch, e.mismatch);
    const gate::Status st = model.status(cycle, in);
    log->check(dut->gate_ckpt_req == st.ckpt_req, "cycle %lu ckpt_req %d expected %d", cycle,
               dut->gate_ckpt_req, st.ckpt_req);
    log->check(dut->gate_replay_armed == st.replay_armed && rsp_wait() == st.rsp_wait &&
                   dut->gate_ckpt_wait == st.ckpt_wait && dut->gate_dev_parked == st.parked,
               "cycle %lu armed/response wait/ckpt wait/parked %d%d%d%d expected %d%d%d%d", cycle,
               dut->gate_replay_armed, rsp_wait(), dut->gate_ckpt_wait,
               dut->gate_dev_parked, st.replay_armed, st.rsp_wait, st.ckpt_wait, st.parked);
    log->check(dut->rec_valid == e.view.valid && dut->rec_done == e.view.done,
               "cycle %lu record valid/done %d%d expected %d%d", cycle, dut->rec_valid,
               dut->rec_done, e.view.valid, e.view.done);
    if (e.view.valid) {
      log->check(dut->rec_addr == e.view.req.addr && dut->rec_size == e.view.req.size &&
                     dut->rec_write == e.view.req.write && dut->rec_wdata == e.view.req.wdata &&
                     dut->rec_priv == e.view.req.priv && dut->rec_tag == e.view.tag,
                 "cycle %lu record request fields", cycle);
    }
    if (e.view.done && !model.view_double()) {
      log->check(dut->rec_rdata == e.view.rdata && dut->rec_err == e.view.err,
                 "cycle %lu record response %016lx/%d expected %016lx/%d", cycle, dut->rec_rdata,
                 dut->rec_err, e.view.rdata, e.view.err);
    }
    log->check(dut->rec_single == e.single && dut->rec_double == e.uncorrectable,
               "cycle %lu record check flags %x/%x expected %x/%x", cycle, dut->rec_single,
               dut->rec_double, e.single, e.uncorrectable);
  }

  // one clock: drive, compare, advance the model, then the edge
  void tick() {
    environment_before();
    apply();
    dut->clk = 0;
    dut->eval();
    if (in.rst_n) compare();
    if (rsp_wait()) wait_cycles.push_back(cycle);
    if (dut->dev_rsp_valid) {
      rsp_cycle = cycle;
      rsp_rdata = dut->dev_rsp_rdata;
      rsp_err = dut->dev_rsp_err;
    }
    if (in.mst_rsp_valid) mst_rsp_cycle = cycle;
    if (model.out.view.done && !record_done_cycle) record_done_cycle = cycle;
    if ((dut->mst_req_valid || dut->reg_req_valid) && !first_issue_cycle) first_issue_cycle = cycle;
    if (dut->dev_rsp_valid) responses++;
    if (dut->gate_timeout) {
      timeouts++;
      timeout_cycle = cycle;
    }
    if (dut->gate_replay_mismatch) mismatches++;
    environment_after();
    if (in.rst_n) {
      model.step(cycle, in);
    } else {
      model.reset();
    }
    dut->clk = 1;
    dut->eval();
    sva_check(context.get(), log, cycle);
    context->timeInc(1);
    cycle++;
  }

  void environment_before() {
    in.reg_rsp_valid = reg_reply_next;
    in.reg_rsp_rdata = reg_reply_next ? reg_reply_data : 0;
    in.reg_rsp_err = reg_reply_next && reg_reply_err;
    reg_reply_next = false;
    in.mst_rsp_valid = false;
    in.mst_rsp_rdata = 0;
    in.mst_rsp_err = false;
    if (!axi_replies.empty() && axi_replies.front().due <= cycle) {
      in.mst_rsp_valid = true;
      in.mst_rsp_rdata = axi_replies.front().rdata;
      in.mst_rsp_err = axi_replies.front().err;
      axi_replies.pop_front();
    }
    if (random_ready) {
      in.reg_req_ready = rand(4) != 0;
      in.mst_req_ready = rand(3) != 0;
    }
    if (channel_stuck) in.mst_req_ready = false;
    in.mst_req_blocked = channel_stuck && dut->mst_req_valid;
  }

  void environment_after() {
    if (dut->reg_req_valid && in.reg_req_ready) {
      reg_issued++;
      reg_reply_next = true;
      reg_reply_data = rng();
      reg_reply_err = rand(8) == 0;
    }
    if (dut->mst_req_valid && in.mst_req_ready) {
      axi_issued++;
      uint64_t data = (uint64_t(rng()) << 32) | rng();
      axi_replies.push_back({cycle + 1 + axi_latency, data, axi_err_next});
    }
  }

  void reset(int cycles = 3) {
    in = Inputs();
    axi_replies.clear();
    reg_reply_next = false;
    in.rst_n = false;
    for (int i = 0; i < cycles; i++) tick();
    in.rst_n = true;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  // present a request and hold it until the response or the limit
  int access(const Request& req, int limit = 400) {
    in.req = req;
    in.req.valid = true;
    int before = responses;
    int waited = 0;
    while (responses == before && waited < limit) {
      tick();
      waited++;
    }
    in.req.valid = false;
    return waited;
  }
};

Request axi_read(uint32_t addr, int size = 3) {
  Request r;
  r.valid = true;
  r.addr = addr;
  r.size = size;
  r.priv = true;
  return r;
}

Request axi_write(uint32_t addr, uint64_t data, int size = 3) {
  Request r = axi_read(addr, size);
  r.write = true;
  r.wdata = data;
  return r;
}

// directed cases
void test_issue_after_compare(TestLog& log, uint32_t seed) {
  log.begin("issue_after_compare");
  Bench b(&log, seed);
  b.reset();
  b.run(2);
  uint64_t t = b.cycle;
  b.in.req = axi_read(0x40000010);
  uint64_t issue_cycle = 0;
  for (int i = 0; i < 12; i++) {
    b.tick();
    if (b.dut->mst_req_valid && !issue_cycle) issue_cycle = b.cycle;
  }
  // outputs are read after the edge, so issue_cycle is the first cycle with valid high
  log.check(issue_cycle == t + 5, "issued in cycle %lu, expected %lu", issue_cycle, t + 5);
  log.check(b.responses == 1, "responses %d", b.responses);
  b.in.req.valid = false;
  b.run(4);
  log.check(b.axi_issued == 1, "axi issues %d", b.axi_issued);
  log.end();
}

// a field of the held request changes after presentation, as a flipped bit in the main core would
Request changed_field(const Request& r, int field) {
  Request c = r;
  switch (field) {
    case 0: c.addr ^= 0x8; break;
    case 1: c.write = !c.write; break;
    case 2: c.size = c.size == 3 ? 2 : 3; break;
    case 3: c.wdata ^= 1ull << 5; break;
    default: c.priv = !c.priv; break;
  }
  return c;
}

void test_payload_latched(TestLog& log, uint32_t seed) {
  log.begin("payload_latched_at_presentation");
  const char* names[] = {"addr", "write", "size", "wdata", "priv"};
  for (int to_regs = 0; to_regs < 2; to_regs++) {
    for (int field = 0; field < 5; field++) {
      for (int delay = 1; delay <= 3; delay++) {
        Bench b(&log, seed);
        b.reset();
        Request first = to_regs ? axi_write(0x80020010, 0x5A5AC3C3, 2)
                                : axi_write(0x40000010, 0x0123456789ABCDEFull, 3);
        b.in.req = first;
        bool seen = false;
        for (int i = 0; i < 40 && b.responses == 0; i++) {
          if (i == delay) b.in.req = changed_field(first, field);
          b.tick();
          if (!seen && to_regs && b.dut->reg_req_valid) {
            seen = true;
            log.check(b.dut->reg_req_addr == (first.addr & 0xFFF) && b.dut->reg_req_write &&
                          b.dut->reg_req_wdata == uint32_t(first.wdata),
                      "%s changed at t+%d: register request %03x/%d/%08x", names[field], delay,
                      b.dut->reg_req_addr, b.dut->reg_req_write, b.dut->reg_req_wdata);
          }
          if (!seen && !to_regs && b.dut->mst_req_valid) {
            seen = true;
            log.check(b.dut->mst_req_addr == first.addr && b.dut->mst_req_write &&
                          b.dut->mst_req_size == first.size && b.dut->mst_req_wdata == first.wdata &&
                          b.dut->mst_req_priv == first.priv,
                      "%s changed at t+%d: axi request %08x/%d/%d/%016lx/%d", names[field], delay,
                      b.dut->mst_req_addr, b.dut->mst_req_write, b.dut->mst_req_size,
                      b.dut->mst_req_wdata, b.dut->mst_req_priv);
          }
        }
        log.check(seen && b.responses == 1, "%s changed at t+%d: issued %d, responses %d",
                  names[field], delay, seen, b.responses);
        b.in.req.valid = false;
        b.run(3);
        log.check(b.dut->rec_valid && b.dut->rec_addr == first.addr &&
                      b.dut->rec_write == first.write && b.dut->rec_size == first.size &&
                      b.dut->rec_wdata == first.wdata && b.dut->rec_priv == first.priv,
                  "%s changed at t+%d: record holds %08x", names[field], delay, b.dut->rec_addr);
      }
    }
  }
  log.end();
}

void test_alarm_drops(TestLog& log, uint32_t seed) {
  log.begin("alarm_at_t4_drops");
  Bench b(&log, seed);
  b.reset();
  for (int when = 0; when <= 4; when++) {
    b.in.req = axi_write(0x10000000 + when * 8, 0x1234 + when);
    for (int i = 0; i < 10; i++) {
      b.in.cmp_alarm = (i == when);
      b.tick();
    }
    b.in.cmp_alarm = false;
    b.in.req.valid = false;
    b.run(3);
  }
  log.check(b.axi_issued == 0, "dropped requests issued %d times", b.axi_issued);
  log.check(b.responses == 0, "dropped requests answered %d times", b.responses);
  // the next request is served normally
  b.access(axi_read(0x10000100));
  b.run(3);
  log.check(b.axi_issued == 1 && b.responses == 1, "after drops: issues %d responses %d",
            b.axi_issued, b.responses);
  // gate_drop from the top drops a waiting request too
  b.in.req = axi_read(0x10000200);
  b.tick();
  b.in.drop = true;
  b.tick();
  b.in.drop = false;
  b.run(8);
  b.in.req.valid = false;
  b.run(2);
  log.check(b.axi_issued == 1, "gate_drop: issues %d", b.axi_issued);
  log.end();
}

void test_committed_not_cancelled(TestLog& log, uint32_t seed) {
  log.begin("committed_not_cancelled");
  Bench b(&log, seed);
  b.reset();
  b.axi_latency = 20;
  b.in.req = axi_write(0x20000008, 0xCAFE, 3);
  b.run(8);
  log.check(b.axi_issued == 1, "not issued before the alarm");
  b.in.cmp_alarm = true;
  b.in.drop = true;
  b.tick();
  b.in.cmp_alarm = false;
  b.in.drop = false;
  int waited = b.access(b.in.req);
  log.check(b.responses == 1, "committed access answered %d times after %d cycles", b.responses,
            waited);
  log.check(b.axi_issued == 1, "axi issues %d", b.axi_issued);
  log.end();
}

void test_one_outstanding(TestLog& log, uint32_t seed) {
  log.begin("one_outstanding");
  Bench b(&log, seed);
  b.reset();
  b.axi_latency = 30;
  b.in.req = axi_read(0x30000000);
  b.run(10);
  // the core abandons the access, as after a flush, and presents another
  b.in.req.valid = false;
  b.run(2);
  uint64_t second = b.cycle;
  b.in.req = axi_read(0x30000040);
  uint64_t second_issue = 0;
  for (int i = 0; i < 60 && b.responses == 0; i++) {
    b.tick();
    if (b.axi_issued == 2 && !second_issue) second_issue = b.cycle;
  }
  log.check(second_issue > second + 25, "second access issued at %lu before the first finished",
            second_issue);
  log.check(b.responses == 1, "responses %d", b.responses);
  log.end();
}

void test_timeout_and_late_response(TestLog& log, uint32_t seed) {
  log.begin("timeout_late_response");
  Bench b(&log, seed);
  b.reset();
  b.in.timeout = 16;
  b.axi_latency = 60;
  int first_wait = b.access(axi_read(0x50000000));
  log.check(first_wait >= 16 && first_wait < 40, "timeout after %d cycles", first_wait);
  // a new axi access before the late response drains: error, not issued
  int issued = b.axi_issued;
  b.run(1);
  b.access(axi_read(0x50000100));
  log.check(b.axi_issued == issued, "issued while draining");
  // a register access goes through meanwhile
  Request reg = axi_read(0x80020000, 2);
  b.access(reg);
  log.check(b.reg_issued == 1, "register access while draining not issued");
  // the late response arrives and is dropped, then a new access gets its own data
  while (!b.axi_replies.empty()) b.tick();
  b.run(2);
  b.axi_latency = 2;
  int before = b.responses;
  b.access(axi_read(0x50000200));
  log.check(b.responses == before + 1 && b.axi_issued == issued + 1,
            "fresh access after drain: responses %d issues %d", b.responses - before,
            b.axi_issued - issued);
  log.end();
}

void test_quiesced_no_timeout(TestLog& log, uint32_t seed) {
  log.begin("quiesced_access_no_timeout");
  Bench b(&log, seed);
  b.reset();
  b.in.timeout = 16;
  b.in.req = axi_read(0x40000020);
  // committed, then the safe state quiesces the master before it takes the request
  for (int i = 0; i < 12 && !b.dut->mst_req_valid; i++) b.tick();
  log.check(b.dut->mst_req_valid, "access not committed");
  uint64_t quiesced = b.cycle;
  b.in.drop = true;
  b.in.mst_req_ready = false;
  bool error_seen = false;
  for (int i = 0; i < 40 && b.responses == 0; i++) {
    b.tick();
    error_seen = error_seen || (b.dut->dev_rsp_valid && b.dut->dev_rsp_err);
  }
  log.check(b.responses == 1 && error_seen, "responses %d, error %d", b.responses, error_seen);
  log.check(b.rsp_cycle == quiesced + 16 + 1, "error response in cycle %lu, quiesced in %lu",
            b.rsp_cycle, quiesced);
  log.check(b.timeouts == 0, "timeout reported for an access that never reached the bus");
  b.in.req.valid = false;
  b.run(20);
  log.check(b.timeouts == 0 && b.axi_issued == 0, "timeouts %d, issues %d", b.timeouts,
            b.axi_issued);
  log.end();
}

// the master takes a request in cycle m and raises its axi valid in cycle a = m + 1, and it
// passes the response handshake of cycle h to the gate in cycle h + 1
void test_axi_wait_not_counted(TestLog& log, uint32_t seed) {
  log.begin("axi_wait_not_counted");
  const uint32_t timeout = 16;
  const int held_cycles = 6;
  for (int split = 0; split < 2; split++) {
    for (int write = 0; write < 2; write++) {
      for (int late = 0; late < 2; late++) {
        Bench b(&log, seed);
        b.reset();
        b.in.timeout = timeout;
        b.in.split = split;
        b.in.mst_req_ready = false;
        // handshake in a + BUS_TIMEOUT - 2, the last on time, or one cycle later
        b.axi_latency = late ? timeout : timeout - 1;
        uint32_t addr = 0x30000100u + 8 * (4 * split + 2 * write + late);
        Request req = write ? axi_write(addr, 0x1122334455667788ull) : axi_read(addr);
        b.in.req = req;
        int waited = 0;
        uint64_t take = 0;
        uint64_t reply_data = 0;
        for (int i = 0; i < 80 && b.responses == 0; i++) {
          if (b.dut->mst_req_valid && !take) {
            b.in.mst_req_ready = ++waited > held_cycles;
            if (b.in.mst_req_ready) take = b.cycle;
          }
          b.tick();
          if (take && !reply_data && !b.axi_replies.empty()) {
            reply_data = b.axi_replies.back().rdata;
          }
          b.in.mst_req_ready = true;
        }
        b.in.req.valid = false;
        uint64_t a = take + 1;
        const char* kind = write ? "store" : "load";
        const char* mode = split ? "split" : "lockstep";
        log.check(take != 0 && b.responses == 1, "%s %s: taken in %lu, responses %d", mode, kind,
                  take, b.responses);
        log.check(b.rsp_cycle == a + timeout, "%s %s: response in cycle %lu, expected %lu", mode,
                  kind, b.rsp_cycle, a + timeout);
        if (late) {
          log.check(b.timeouts == 1 && b.timeout_cycle == a + timeout,
                    "%s late %s: %d timeouts, reported in %lu, expected %lu", mode, kind,
                    b.timeouts, b.timeout_cycle, a + timeout);
          b.run(4);
          log.check(b.rsp_err && b.rsp_rdata == 0 && b.responses == 1,
                    "%s late %s: response %016lx/%d, %d responses", mode, kind, b.rsp_rdata,
                    b.rsp_err, b.responses);
        } else {
          log.check(!b.rsp_err && (write || b.rsp_rdata == reply_data),
                    "%s %s: response %016lx/%d, expected %016lx/0", mode, kind, b.rsp_rdata,
                    b.rsp_err, reply_data);
          b.run(4);
        }
        log.check(b.timeouts == late, "%s %s: %d timeouts after the response", mode, kind,
                  b.timeouts);
      }
    }
  }

  // an access held back by the arbiter when the safe state quiesces the master
  Bench b(&log, seed);
  b.reset();
  b.in.timeout = timeout;
  b.in.split = true;
  b.in.mst_req_ready = false;
  b.in.req = axi_read(0x30000200);
  int waited = 0;
  for (int i = 0; i < 20 && waited < held_cycles; i++) {
    b.tick();
    if (b.dut->mst_req_valid) waited++;
  }
  uint64_t quiesced = b.cycle;
  b.in.drop = true;
  for (int i = 0; i < 40 && b.responses == 0; i++) b.tick();
  log.check(b.responses == 1 && b.rsp_cycle == quiesced + timeout + 1,
            "held then quiesced: %d responses, in cycle %lu, quiesced in %lu", b.responses,
            b.rsp_cycle, quiesced);
  log.check(b.timeouts == 0 && b.axi_issued == 0, "held then quiesced: %d timeouts, %d issues",
            b.timeouts, b.axi_issued);
  log.end();
}

// split mode, the channel held by the other core's timed-out transfer
void test_split_stuck_presented(TestLog& log, uint32_t seed) {
  log.begin("split_stuck_presented");
  Bench b(&log, seed);
  b.reset();
  b.in.timeout = 16;
  b.in.split = true;
  b.channel_stuck = true;
  for (int write = 0; write < 2; write++) {
    uint64_t t = b.cycle;
    uint32_t addr = 0x30000400u + 8 * write;
    int before = b.responses;
    b.access(write ? axi_write(addr, 0x0102030405060708ull) : axi_read(addr), 40);
    const char* kind = write ? "store" : "load";
    log.check(b.responses == before + 1 && b.rsp_cycle == t + 3 && b.rsp_err && b.rsp_rdata == 0,
              "%s: %d responses, in cycle %lu, expected %lu, error %d", kind,
              b.responses - before, b.rsp_cycle, t + 3, b.rsp_err);
    log.check(!b.dut->mst_req_valid, "%s: request not withdrawn", kind);
    b.run(2);
  }
  log.check(b.timeouts == 0 && b.axi_issued == 0, "%d timeouts, %d issues", b.timeouts,
            b.axi_issued);

  // the held transfer is accepted, so the channel is free again
  b.channel_stuck = false;
  b.in.mst_req_ready = true;
  b.axi_latency = 2;
  int before = b.responses;
  b.access(axi_read(0x30000480));
  log.check(b.responses == before + 1 && !b.rsp_err && b.axi_issued == 1,
            "after release: %d responses, error %d, %d issues", b.responses - before, b.rsp_err,
            b.axi_issued);
  log.end();
}

void test_split_stuck_waiting(TestLog& log, uint32_t seed) {
  log.begin("split_stuck_waiting");
  const uint32_t timeout = 16;
  for (int write = 0; write < 2; write++) {
    Bench b(&log, seed);
    b.reset();
    b.in.timeout = timeout;
    b.in.split = true;
    b.in.mst_req_ready = false;
    uint32_t addr = 0x30000500u + 8 * write;
    b.in.req = write ? axi_write(addr, 0x1111222233334444ull) : axi_read(addr);
    // waits behind the other core's transfer, longer than its own timeout, until that one
    // times out and the master refuses this request
    int waited = 0;
    uint64_t stuck = 0;
    for (int i = 0; i < 80 && b.responses == 0; i++) {
      if (b.dut->mst_req_valid && ++waited == 24) {
        b.channel_stuck = true;
        stuck = b.cycle;
      }
      b.tick();
      if (!b.channel_stuck) b.in.mst_req_ready = false;
    }
    b.in.req.valid = false;
    const char* kind = write ? "store" : "load";
    log.check(stuck != 0 && b.responses == 1 && b.rsp_cycle == stuck + 1 && b.rsp_err,
              "%s: refused in %lu, %d responses, in cycle %lu, error %d", kind, stuck,
              b.responses, b.rsp_cycle, b.rsp_err);
    log.check(!b.dut->mst_req_valid, "%s: request not withdrawn", kind);
    b.run(timeout + 4);
    log.check(b.timeouts == 0 && b.axi_issued == 0 && b.responses == 1,
              "%s: %d timeouts, %d issues, %d responses", kind, b.timeouts, b.axi_issued,
              b.responses);

    // freed, the next access of this core goes out and gets its data
    b.channel_stuck = false;
    b.in.mst_req_ready = true;
    b.axi_latency = 2;
    b.access(axi_read(0x30000580));
    log.check(b.responses == 2 && !b.rsp_err && b.axi_issued == 1,
              "%s, then freed: %d responses, error %d, %d issues", kind, b.responses, b.rsp_err,
              b.axi_issued);
  }

  // in the safe state the refusal gives way to the quiesced master's timer
  Bench b(&log, seed);
  b.reset();
  b.in.timeout = timeout;
  b.in.split = true;
  b.in.mst_req_ready = false;
  b.in.req = axi_read(0x30000600);
  for (int i = 0; i < 20 && !b.dut->mst_req_valid; i++) b.tick();
  uint64_t quiesced = b.cycle;
  b.in.drop = true;
  b.channel_stuck = true;
  for (int i = 0; i < 40 && b.responses == 0; i++) b.tick();
  log.check(b.responses == 1 && b.rsp_cycle == quiesced + timeout + 1 && b.timeouts == 0,
            "quiesced: %d responses, in cycle %lu, expected %lu, %d timeouts", b.responses,
            b.rsp_cycle, quiesced + timeout + 1, b.timeouts);
  log.end();
}

void test_register_routing(TestLog& log, uint32_t seed) {
  log.begin("register_routing");
  Bench b(&log, seed);
  b.reset();
  b.access(axi_read(0x80020004, 2));
  b.access(axi_write(0x80020008, 0x4C4F434B, 2));
  b.access(axi_read(0x80020002, 1));
  b.access(axi_read(0x80020008, 3));
  b.access(axi_read(0x80020FFC, 2));
  b.access(axi_read(0x80021000, 2));
  b.run(3);
  log.check(b.reg_issued == 3, "register issues %d", b.reg_issued);
  log.check(b.axi_issued == 1, "axi issues %d", b.axi_issued);
  log.end();
}

void test_checkpoint_hook(TestLog& log, uint32_t seed) {
  log.begin("checkpoint_hook");
  Bench b(&log, seed);
  b.reset();
  b.in.ckpt_done = false;
  b.in.req = axi_read(0x60000000);
  b.run(12);
  log.check(b.axi_issued == 0, "issued before the checkpoint was validated");
  b.in.ckpt_done = true;
  b.in.ckpt_tag = 0x5A;
  b.tick();
  b.in.ckpt_done = false;
  b.in.ckpt_tag = 0;
  b.access(b.in.req);
  b.run(3);
  log.check(b.axi_issued == 1, "issues %d", b.axi_issued);
  log.check(b.dut->rec_tag == 0x5A, "record tag %02x", b.dut->rec_tag);
  log.end();
}

// A corrected word raises its own flag one cycle after the read, and an uncorrectable data word
// counts at an arm only when the arm finds the record's tag.
void test_record_secded(TestLog& log, uint32_t seed) {
  log.begin("record_secded");
  Bench b(&log, seed);
  b.reset();
  b.access(axi_write(0x70000010, 0x0123456789ABCDEFull));
  b.run(3);
  auto* root = b.dut->rootp;
  root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_wdata_q ^= (1ull << 17);
  b.model.corrected |= gate::kWordWdata;
  b.tick();
  log.check(b.dut->rec_wdata == 0x0123456789ABCDEFull, "corrected wdata %016lx", b.dut->rec_wdata);
  log.check(b.dut->rec_single == gate::kWordWdata && !b.dut->rec_double,
            "single flip flags %x/%x", b.dut->rec_single, b.dut->rec_double);
  root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_rdata_q ^= (1ull << 3);
  root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_rdata_q ^= (1ull << 40);
  b.model.uncorrect |= gate::kWordRdata;
  b.model.refresh_view();
  b.run(3);
  log.check(b.dut->rec_double == gate::kWordRdata, "double flip flags %x", b.dut->rec_double);

  // another tag: the record stays unarmed and its data words are not its arm's concern
  b.in.replay_arm = true;
  b.in.replay_tag = 0x5;
  b.tick();
  b.in.replay_arm = false;
  log.check(!b.dut->gate_replay_armed && !b.dut->gate_replay_mismatch,
            "unarmed record: armed %d mismatch %d", b.dut->gate_replay_armed,
            b.dut->gate_replay_mismatch);
  b.run(2);

  // its own tag: the record is armed and the uncorrectable word is reported at once
  b.in.replay_arm = true;
  b.in.replay_tag = 0;
  b.tick();
  b.in.replay_arm = false;
  log.check(b.dut->gate_replay_armed && b.dut->gate_replay_mismatch,
            "armed record: armed %d mismatch %d", b.dut->gate_replay_armed,
            b.dut->gate_replay_mismatch);
  b.run(2);
  log.end();
}

void test_replay(TestLog& log, uint32_t seed) {
  log.begin("replay_match_mismatch");
  Bench b(&log, seed);
  b.reset();
  b.axi_latency = 25;
  b.in.ckpt_tag = 0x21;
  Request store = axi_write(0x90000020, 0xFEEDF00D, 2);
  b.in.req = store;
  b.run(10);
  // alarm after commit, the core is flushed and re-executes the same store
  b.in.cmp_alarm = true;
  b.in.drop = true;
  b.tick();
  b.in.cmp_alarm = false;
  b.in.drop = false;
  b.run(3);
  b.in.req.valid = false;
  b.run(4);
  b.in.replay_arm = true;
  b.in.replay_tag = 0x21;
  b.tick();
  b.in.replay_arm = false;
  b.in.ckpt_tag = 0x22;
  b.run(2);
  int waited = b.access(store);
  log.check(b.responses == 1, "replayed access answered %d times", b.responses);
  log.check(b.axi_issued == 1, "replayed access issued again (%d issues) after %d", b.axi_issued,
            waited);

  // tag other than the target: the access is new
  b.run(3);
  b.in.replay_arm = true;
  b.in.replay_tag = 0x99;
  b.tick();
  b.in.replay_arm = false;
  b.access(store);
  log.check(b.axi_issued == 2, "unmatched tag did not issue the access");

  // matching tag, different request: mismatch, nothing issued
  b.run(3);
  b.in.replay_arm = true;
  b.in.replay_tag = 0x22;
  b.tick();
  b.in.replay_arm = false;
  b.in.req = axi_write(0x90000020, 0xBAD, 2);
  bool mismatch_seen = false;
  for (int i = 0; i < 30; i++) {
    b.tick();
    mismatch_seen = mismatch_seen || b.dut->gate_replay_mismatch;
  }
  b.in.req.valid = false;
  b.run(2);
  log.check(mismatch_seen, "mismatch not reported");
  log.check(b.axi_issued == 2, "mismatched access issued");
  log.end();
}

void test_record_retire_and_wait(TestLog& log, uint32_t seed) {
  log.begin("record_retire_and_wait");
  Bench b(&log, seed);
  b.reset();
  b.axi_latency = 30;
  b.in.ckpt_tag = 0x40;
  Request load = axi_read(0x90000200);
  b.in.req = load;
  b.run(8);
  // committed, then the alarm parks the core's access until the flush
  b.in.cmp_alarm = true;
  b.tick();
  b.in.cmp_alarm = false;
  log.check(b.dut->gate_dev_parked, "committed access not parked after the alarm");
  b.run(3);
  b.in.req.valid = false;
  b.run(2);
  b.in.replay_arm = true;
  b.in.replay_tag = 0x40;
  b.tick();
  b.in.replay_arm = false;
  log.check(b.dut->gate_replay_armed, "record not armed for its tag");
  // the re-executed load waits for the outstanding response
  b.in.req = load;
  int waits = 0;
  int before = b.responses;
  for (int i = 0; i < 60 && b.responses == before; i++) {
    b.tick();
    waits += b.rsp_wait();
  }
  b.in.req.valid = false;
  log.check(b.responses == before + 1 && b.axi_issued == 1, "replayed load answered %d issued %d",
            b.responses - before, b.axi_issued);
  log.check(waits > 0, "no response wait reported");
  b.run(3);

  // a validation retires the record, so the same tag no longer arms it
  b.in.rec_retire = true;
  b.tick();
  b.in.rec_retire = false;
  b.run(2);
  log.check(!b.dut->rec_valid, "record still valid after retirement");
  b.in.replay_arm = true;
  b.in.replay_tag = 0x40;
  b.tick();
  b.in.replay_arm = false;
  log.check(!b.dut->gate_replay_armed, "retired record armed");

  // checkpoint wait after the compare
  b.in.ckpt_done = false;
  b.in.ckpt_tag = 0x41;
  b.in.req = axi_read(0x90000208);
  int ckpt_waits = 0;
  for (int i = 0; i < 12; i++) {
    b.tick();
    ckpt_waits += b.dut->gate_ckpt_wait;
  }
  log.check(ckpt_waits > 0 && b.axi_issued == 1, "checkpoint wait %d issued %d", ckpt_waits,
            b.axi_issued);
  b.in.ckpt_done = true;
  b.access(b.in.req);
  log.check(b.axi_issued == 2, "access after its checkpoint not issued");
  b.run(3);
  log.end();
}

// cycles from first to last inclusive, none missing
bool span_is(const std::vector<uint64_t>& cycles, uint64_t first, uint64_t last) {
  if (cycles.empty() || cycles.front() != first || cycles.back() != last) return false;
  for (size_t i = 1; i < cycles.size(); i++) {
    if (cycles[i] != cycles[i - 1] + 1) return false;
  }
  return true;
}

void test_rsp_wait(TestLog& log, uint32_t seed) {
  log.begin("response_wait");

  // issued access: from the commit cycle up to the cycle before the response reaches the core
  for (int to_regs = 0; to_regs < 2; to_regs++) {
    Bench b(&log, seed);
    b.reset();
    b.axi_latency = 9;
    b.run(2);
    b.wait_cycles.clear();
    b.first_issue_cycle = 0;
    b.access(to_regs ? axi_read(0x80020008, 2) : axi_read(0x40000040));
    log.check(b.responses == 1 && span_is(b.wait_cycles, b.first_issue_cycle - 1, b.rsp_cycle - 1),
              "%s access: %zu wait cycles from %lu, issue %lu, response %lu",
              to_regs ? "register" : "axi", b.wait_cycles.size(),
              b.wait_cycles.empty() ? 0 : b.wait_cycles.front(), b.first_issue_cycle, b.rsp_cycle);
  }

  // answered from the record: from the commit cycle until the response reaches the core
  {
    Bench b(&log, seed);
    b.reset();
    b.axi_latency = 40;
    b.in.ckpt_tag = 0x52;
    Request load = axi_read(0x90000300);
    b.in.req = load;
    b.run(8);
    b.in.cmp_alarm = true;
    b.in.drop = true;
    b.tick();
    b.in.cmp_alarm = false;
    b.in.drop = false;
    b.run(3);
    b.in.req.valid = false;
    b.run(2);
    b.in.replay_arm = true;
    b.in.replay_tag = 0x52;
    b.tick();
    b.in.replay_arm = false;
    b.wait_cycles.clear();
    b.record_done_cycle = 0;
    uint64_t presented = b.cycle;
    b.access(load);
    log.check(b.responses == 1 && b.axi_issued == 1, "record answer: responses %d issues %d",
              b.responses, b.axi_issued);
    log.check(b.record_done_cycle > b.mst_rsp_cycle &&
                  span_is(b.wait_cycles, presented + 4, b.record_done_cycle) &&
                  b.rsp_cycle == b.record_done_cycle + 1,
              "record answer: %zu wait cycles from %lu, presented %lu, bus response %lu, record "
              "%lu, core response %lu",
              b.wait_cycles.size(), b.wait_cycles.empty() ? 0 : b.wait_cycles.front(), presented,
              b.mst_rsp_cycle, b.record_done_cycle, b.rsp_cycle);

    // the same record armed again once its response is in: the commit and read cycles only
    b.run(3);
    b.in.replay_arm = true;
    b.tick();
    b.in.replay_arm = false;
    b.wait_cycles.clear();
    presented = b.cycle;
    b.access(load);
    log.check(b.responses == 2 && b.rsp_cycle == presented + 6 &&
                  span_is(b.wait_cycles, presented + 4, b.rsp_cycle - 1),
              "recorded response: %zu wait cycles, answered at %lu, presented %lu",
              b.wait_cycles.size(), b.rsp_cycle, presented);
  }

  // held behind an access committed before the alarm: from the compare and checkpoint through the
  // old response, the commit and the new issue, up to the cycle before its own response
  {
    Bench b(&log, seed);
    b.reset();
    b.axi_latency = 40;
    b.in.req = axi_write(0x90000400, 0x77);
    b.run(8);
    b.in.cmp_alarm = true;
    b.in.drop = true;
    b.tick();
    b.in.cmp_alarm = false;
    b.in.drop = false;
    b.run(3);
    b.in.req.valid = false;
    b.run(2);
    b.wait_cycles.clear();
    b.first_issue_cycle = 0;
    b.in.ckpt_done = false;
    b.in.req = axi_read(0x90000408);
    uint64_t presented = b.cycle;
    int ckpt_waits = 0;
    for (int i = 0; i < 8; i++) {
      b.tick();
      ckpt_waits += b.dut->gate_ckpt_wait;
    }
    b.in.ckpt_done = true;
    uint64_t old_response = 0;
    for (int i = 0; i < 200 && b.responses == 0; i++) {
      b.tick();
      if (b.mst_rsp_cycle && !old_response) old_response = b.mst_rsp_cycle;
    }
    b.in.req.valid = false;
    b.run(2);
    log.check(b.responses == 1 && b.axi_issued == 2 && old_response > presented + 8,
              "held access: responses %d issues %d old response %lu", b.responses, b.axi_issued,
              old_response);
    log.check(ckpt_waits > 0, "no checkpoint wait before the hold");
    log.check(span_is(b.wait_cycles, presented + 8, b.rsp_cycle - 1),
              "held access: %zu wait cycles from %lu, presented %lu, old response %lu, answered %lu",
              b.wait_cycles.size(), b.wait_cycles.empty() ? 0 : b.wait_cycles.front(), presented,
              old_response, b.rsp_cycle);
  }
  log.end();
}

void test_replay_corrected(TestLog& log, uint32_t seed) {
  log.begin("replay_corrects_record");
  Bench b(&log, seed);
  b.reset();
  b.axi_latency = 12;
  b.in.ckpt_tag = 0x33;
  Request load = axi_read(0x90000100);
  b.in.req = load;
  b.run(8);
  b.in.cmp_alarm = true;
  b.tick();
  b.in.cmp_alarm = false;
  b.run(2);
  b.in.req.valid = false;
  b.run(10);
  log.check(b.responses == 0 && b.axi_issued == 1, "load answered before the flush");
  uint64_t recorded = b.model.out.view.rdata;
  // one flipped bit in the stored response is corrected on the way to the core
  b.dut->rootp->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_rdata_q ^= (1ull << 9);
  b.model.corrected |= gate::kWordRdata;
  b.run(2);
  log.check(b.dut->rec_single == gate::kWordRdata && b.dut->rec_rdata == recorded,
            "record not corrected");
  b.in.replay_arm = true;
  b.in.replay_tag = 0x33;
  b.tick();
  b.in.replay_arm = false;
  b.in.req = load;
  uint64_t answer = 0;
  for (int i = 0; i < 20 && b.responses == 0; i++) {
    b.tick();
    if (b.dut->dev_rsp_valid) answer = b.dut->dev_rsp_rdata;
  }
  b.in.req.valid = false;
  b.run(2);
  log.check(b.responses == 1 && answer == recorded, "replayed load answered %016lx, recorded %016lx",
            answer, recorded);
  log.check(b.axi_issued == 1, "replayed load issued again");
  log.end();
}

// gate state of an access answered from the record
const int kGateReplay = 3;

// stored request word of the record, 45 bits at the default tag width, and its check byte
const int kReqBits = 45;
const int kReqCheckBits = 8;
const int kReqValidBit = kReqBits - 1;

void flip_request_bit(Bench& b, int bit) {
  auto* root = b.dut->rootp;
  if (bit < kReqBits) {
    root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_req_q ^= 1ull << bit;
  } else {
    root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_req_check_q ^= 1u << (bit - kReqBits);
  }
}

// a load committed with tag 0x33 whose response is in the record, and a flush after the alarm
void recorded_load(Bench& b, const Request& load) {
  b.reset();
  b.axi_latency = 6;
  b.in.ckpt_tag = 0x33;
  b.in.req = load;
  b.run(8);
  b.in.cmp_alarm = true;
  b.in.drop = true;
  b.tick();
  b.in.cmp_alarm = false;
  b.in.drop = false;
  b.run(2);
  b.in.req.valid = false;
  b.run(10);
  b.in.ckpt_tag = 0x34;
}

void arm(Bench& b, uint32_t tag) {
  b.in.replay_arm = true;
  b.in.replay_tag = tag;
  b.tick();
  b.in.replay_arm = false;
}

// Every bit of the request word and its check byte, the valid bit included, is flipped once in a
// present record and once in a retired one. The flip is corrected, so the record neither
// disappears nor comes back, and the re-executed load goes to the bus exactly once in all.
void test_request_word_single(TestLog& log, uint32_t seed) {
  log.begin("request_word_single");
  Request load = axi_read(0x90000100);
  int lost = 0;
  int revived = 0;
  int unflagged = 0;
  int issued_twice = 0;
  int unanswered = 0;
  for (int retired = 0; retired < 2; retired++) {
    for (int bit = 0; bit < kReqBits + kReqCheckBits; bit++) {
      Bench b(&log, seed + bit);
      recorded_load(b, load);
      if (b.responses != 0 || b.axi_issued != 1) {
        log.check(false, "bit %d: load answered %d issued %d before the flush", bit, b.responses,
                  b.axi_issued);
        continue;
      }
      if (retired) {
        b.in.rec_retire = true;
        b.tick();
        b.in.rec_retire = false;
        b.run(2);
      }
      flip_request_bit(b, bit);
      b.model.corrected |= gate::kWordReq;
      b.run(2);
      bool valid = b.dut->rec_valid;
      lost += !retired && !valid;
      revived += retired && valid;
      unflagged += b.dut->rec_single != gate::kWordReq || b.dut->rec_double;
      arm(b, 0x33);
      log.check(b.dut->gate_replay_armed == !retired, "bit %d %s: armed %d", bit,
                retired ? "retired" : "present", b.dut->gate_replay_armed);
      b.access(load, 60);
      issued_twice += b.axi_issued != (retired ? 2 : 1);
      unanswered += b.responses != 1;
      b.run(3);
      log.check(b.mismatches == 0, "bit %d: %d mismatches", bit, b.mismatches);
    }
  }
  log.check(lost == 0 && revived == 0, "%d records lost, %d retired records back", lost, revived);
  log.check(unflagged == 0, "%d flips not reported as corrected", unflagged);
  log.check(issued_twice == 0 && unanswered == 0, "%d wrong issue counts, %d loads unanswered",
            issued_twice, unanswered);
  log.end();
}

// Two bits of the request word in error leave presence and tag unknown, so the arm reports the
// record uncorrectable and does not arm it, for a present and for a retired record.
void test_request_word_double(TestLog& log, uint32_t seed) {
  log.begin("request_word_double");
  Request load = axi_read(0x90000100);
  const int pairs[][2] = {{3, 20}, {kReqValidBit, 0}, {kReqValidBit, kReqBits + 2}, {40, 41}};
  for (int retired = 0; retired < 2; retired++) {
    for (const auto& pair : pairs) {
      Bench b(&log, seed);
      recorded_load(b, load);
      if (retired) {
        b.in.rec_retire = true;
        b.tick();
        b.in.rec_retire = false;
        b.run(2);
      }
      flip_request_bit(b, pair[0]);
      flip_request_bit(b, pair[1]);
      b.model.uncorrect |= gate::kWordReq;
      b.model.refresh_view();
      b.run(3);
      log.check(b.dut->rec_double == gate::kWordReq && !b.dut->rec_valid,
                "bits %d,%d %s: double %x valid %d",
                pair[0], pair[1], retired ? "retired" : "present", b.dut->rec_double,
                b.dut->rec_valid);
      arm(b, 0x33);
      log.check(!b.dut->gate_replay_armed && b.dut->gate_replay_mismatch && b.dut->rec_double,
                "bits %d,%d %s: armed %d, uncorrectable %d%x after the arm", pair[0], pair[1],
                retired ? "retired" : "present", b.dut->gate_replay_armed,
                b.dut->gate_replay_mismatch, b.dut->rec_double);
      b.run(3);
      log.check(b.axi_issued == 1 && b.responses == 0, "bits %d,%d: issued %d answered %d",
                pair[0], pair[1], b.axi_issued, b.responses);
    }
  }
  log.end();
}

// The re-executed load waits in the record state for its outstanding response. A request word bit
// and then a write data word bit go into error, and each raises its own corrected flag. Bits of the
// response data word are then flipped in the cycle in which the record first shows the response,
// which is the cycle whose words the gate answers from: one bit is corrected in the answer, two
// bits withhold it and refuse the access.
void test_answer_cycle_check(TestLog& log, uint32_t seed) {
  log.begin("answer_cycle_check");
  for (int bits = 1; bits <= 2; bits++) {
    Bench b(&log, seed);
    b.reset();
    b.axi_latency = 40;
    b.in.ckpt_tag = 0x61;
    Request load = axi_read(0x90000500);
    b.in.req = load;
    b.run(8);
    b.in.cmp_alarm = true;
    b.in.drop = true;
    b.tick();
    b.in.cmp_alarm = false;
    b.in.drop = false;
    b.run(3);
    b.in.req.valid = false;
    b.run(2);
    arm(b, 0x61);
    b.in.req = load;
    b.run(8);
    auto* root = b.dut->rootp;
    log.check(root->cw_gate__DOT__gate_state_q == kGateReplay && !b.dut->rec_done,
              "%d bits: state %d done %d before the response", bits,
              root->cw_gate__DOT__gate_state_q, b.dut->rec_done);

    root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_req_q ^= 1ull << 5;
    b.model.corrected |= gate::kWordReq;
    b.run(3);
    log.check(b.dut->rec_single == gate::kWordReq, "%d bits: flags %x after the request word",
              bits, b.dut->rec_single);
    root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_wdata_q ^= 1ull << 9;
    b.model.corrected |= gate::kWordWdata;
    b.run(2);
    log.check(b.dut->rec_single == (gate::kWordReq | gate::kWordWdata),
              "%d bits: flags %x after the write data word", bits, b.dut->rec_single);

    for (int i = 0; i < 80 && !b.dut->rec_done; i++) b.tick();
    log.check(b.dut->rec_done && root->cw_gate__DOT__gate_state_q == kGateReplay &&
                  b.responses == 0,
              "%d bits: done %d state %d responses %d at the answer cycle", bits, b.dut->rec_done,
              root->cw_gate__DOT__gate_state_q, b.responses);
    uint64_t recorded = b.model.out.view.rdata;
    root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_rdata_q ^= 1ull << 12;
    if (bits == 2) {
      root->cw_gate__DOT__g_record__DOT__u_rec__DOT__rec_rdata_q ^= 1ull << 50;
      b.model.uncorrect |= gate::kWordRdata;
    } else {
      b.model.corrected |= gate::kWordRdata;
    }
    b.model.refresh_view();
    b.tick();
    if (bits == 1) {
      log.check(b.dut->dev_rsp_valid && b.dut->dev_rsp_rdata == recorded && !b.dut->dev_rsp_err &&
                    (b.dut->rec_single & gate::kWordRdata),
                "one bit: answer %d data %016lx expected %016lx flags %x", b.dut->dev_rsp_valid,
                b.dut->dev_rsp_rdata, recorded, b.dut->rec_single);
    } else {
      log.check(!b.dut->dev_rsp_valid && b.dut->gate_replay_mismatch &&
                    b.dut->rec_double == gate::kWordRdata,
                "two bits: answer %d mismatch %d flags %x", b.dut->dev_rsp_valid,
                b.dut->gate_replay_mismatch, b.dut->rec_double);
    }
    b.run(3);
    b.in.req.valid = false;
    b.run(2);
    log.check(b.responses == (bits == 1 ? 1 : 0) && b.axi_issued == 1,
              "%d bits: responses %d issues %d", bits, b.responses, b.axi_issued);
  }
  log.end();
}

void test_split_mode(TestLog& log, uint32_t seed) {
  log.begin("split_no_compare_wait");
  Bench b(&log, seed);
  b.reset();
  b.in.split = true;
  b.in.cmp_armed = false;
  uint64_t t = b.cycle;
  b.in.req = axi_read(0x40000000);
  uint64_t issue_cycle = 0;
  for (int i = 0; i < 6; i++) {
    b.tick();
    if (b.dut->mst_req_valid && !issue_cycle) issue_cycle = b.cycle;
  }
  log.check(issue_cycle == t + 2, "issued in cycle %lu, expected %lu", issue_cycle, t + 2);
  b.in.req.valid = false;
  b.run(10);
  log.end();
}

void test_disarmed_waits(TestLog& log, uint32_t seed) {
  log.begin("disarmed_comparator_waits");
  Bench b(&log, seed);
  b.reset();
  b.in.cmp_armed = false;
  b.in.req = axi_read(0x40000000);
  b.run(12);
  log.check(b.axi_issued == 0, "issued while the comparator was not armed");
  uint64_t armed_at = b.cycle;
  b.in.cmp_armed = true;
  uint64_t issue_cycle = 0;
  for (int i = 0; i < 6; i++) {
    b.tick();
    if (b.dut->mst_req_valid && !issue_cycle) issue_cycle = b.cycle;
  }
  log.check(issue_cycle == armed_at + 1, "issued in cycle %lu, armed in %lu", issue_cycle,
            armed_at);
  b.access(b.in.req);
  b.run(3);
  log.end();
}

void test_reset_mid_access(TestLog& log, uint32_t seed) {
  log.begin("reset_mid_access");
  Bench b(&log, seed);
  b.reset();
  b.axi_latency = 10;
  b.in.req = axi_read(0x40000000);
  b.run(7);
  b.in.rst_n = false;
  b.tick();
  log.check(!b.dut->mst_req_valid && !b.dut->reg_req_valid, "request held in reset");
  b.tick();
  b.axi_replies.clear();
  b.in.rst_n = true;
  b.in.req.valid = false;
  b.model.reset();
  b.tick();
  // first cycle after reset
  b.access(axi_read(0x40000008));
  log.check(b.responses == 1, "access after reset answered %d times", b.responses);
  log.end();
}

// A one-cycle functional reset at each cycle of an axi access that waits for the master and of a
// register access: asserted and released between edges, asserted and released just after an edge
// as the reset wrapper drives it, or a pulse between two edges that no edge samples. The bound
// checkers must stay quiet, and an access presented in the first cycle after the reset completes.
void test_reset_one_cycle(TestLog& log, uint32_t seed) {
  log.begin("reset_one_cycle_in_traffic");
  const char* shapes[] = {"between edges", "after edges", "pulse"};
  for (int shape = 0; shape < 3; shape++) {
    for (int to_regs = 0; to_regs < 2; to_regs++) {
      for (int when = 0; when < 20; when++) {
        Bench b(&log, seed);
        b.reset();
        b.in.timeout = 16;
        b.axi_latency = 4;
        b.in.req = to_regs ? axi_write(0x80020008, 0x77, 2) : axi_write(0x40000010, 0x55);
        int waited = 0;
        for (int i = 0; i < when && b.responses == 0; i++) {
          if (b.dut->mst_req_valid) b.in.mst_req_ready = ++waited > 3;
          b.tick();
          b.in.mst_req_ready = true;
        }
        b.in.req.valid = false;
        b.axi_replies.clear();
        b.reg_reply_next = false;
        if (shape == 2) {
          b.dut->rst_n = 0;
          b.dut->eval();
          b.dut->rst_n = 1;
          b.dut->eval();
          b.model.reset();
        } else {
          b.in.rst_n = false;
          if (shape == 1) {
            b.dut->rst_n = 0;
            b.dut->eval();
          }
          b.tick();
          b.in.rst_n = true;
          if (shape == 1) {
            b.dut->rst_n = 1;
            b.dut->eval();
          }
        }
        log.check(!b.dut->mst_req_valid && !b.dut->reg_req_valid && !b.dut->dev_rsp_valid,
                  "reset at %d (%s): port active after the reset", when, shapes[shape]);
        int before = b.responses;
        b.access(axi_read(to_regs ? 0x80020000 : 0x40000020, to_regs ? 2 : 3), 60);
        log.check(b.responses == before + 1, "reset at %d (%s): first access answered %d times",
                  when, shapes[shape], b.responses - before);
        b.run(4);
      }
    }
  }
  log.end();
}

// random traffic against the model
void test_random(TestLog& log, uint32_t seed, int cycles) {
  log.begin("random_seed_" + std::to_string(seed));
  Bench b(&log, seed);
  b.reset();
  b.random_ready = true;
  b.in.timeout = 16 + b.rand(24);
  int gap = 0;
  int flush_in = -1;
  int presented = 0;
  int held = 0;
  bool copy_record = false;
  for (int i = 0; i < cycles; i++) {
    b.axi_latency = b.rand(10) == 0 ? 40 + b.rand(40) : b.rand(6);
    if (b.rand(300) == 0) b.in.cmp_armed = !b.in.cmp_armed;
    b.in.cmp_alarm = b.in.cmp_armed && b.rand(200) == 0;
    b.in.drop = b.in.cmp_alarm;
    b.in.ckpt_done = b.rand(3) != 0;
    b.in.ckpt_tag = b.rand(256);
    b.in.replay_arm = b.rand(150) == 0;
    b.in.replay_tag = b.rand(256);
    b.in.rec_retire = b.rand(400) == 0;
    if (b.in.replay_arm && b.rand(2)) {
      b.in.replay_tag = b.dut->rec_tag;
      copy_record = true;
    }
    // a refused request would wait for escalation, so the driver gives up as a flush would
    held = b.in.req.valid ? held + 1 : 0;
    if (held > 300 && flush_in < 0) flush_in = 0;
    if (b.in.cmp_alarm && b.in.req.valid) flush_in = 1 + b.rand(5);
    if (flush_in == 0) {
      b.in.req.valid = false;
      gap = 2;
    }
    if (flush_in >= 0) flush_in--;
    if (!b.in.req.valid) {
      if (gap > 0) {
        gap--;
      } else {
        Request r;
        r.valid = true;
        uint32_t pick = b.rand(8);
        r.size = b.rand(4);
        if (pick < 3) {
          r.size = pick == 0 ? b.rand(4) : 2;
          r.addr = 0x80020000u + (b.rand(0x400) << 2);
        } else {
          r.addr = (0x40000000u + (b.rand(0x10000) << 3)) & ~((1u << r.size) - 1);
        }
        r.write = b.rand(2);
        r.wdata = r.write ? ((uint64_t(b.rng()) << 32) | b.rng()) : 0;
        r.priv = b.rand(2);
        if (copy_record && b.dut->rec_valid) {
          r.addr = b.dut->rec_addr;
          r.size = b.dut->rec_size;
          r.write = b.dut->rec_write;
          r.wdata = b.dut->rec_wdata;
          r.priv = b.dut->rec_priv;
          copy_record = false;
        }
        b.in.req = r;
        presented++;
      }
    }
    int before = b.responses;
    b.tick();
    if (b.responses != before) {
      b.in.req.valid = false;
      gap = b.rand(2) ? 0 : b.rand(4);
    }
  }
  // a commit in the last cycle reaches its port one cycle later
  b.in.req.valid = false;
  b.tick();
  b.tick();
  log.check(b.model.issues == b.axi_issued + b.reg_issued, "issue count %d expected %d",
            b.axi_issued + b.reg_issued, b.model.issues);
  std::printf("  %d presented, %d answered, %d axi, %d register, %d timeouts, %d mismatches\n",
              presented, b.responses, b.axi_issued, b.reg_issued, b.timeouts, b.mismatches);
  log.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_from_args(argc, argv, 1);
  TestLog log;
  test_issue_after_compare(log, seed);
  test_payload_latched(log, seed);
  test_alarm_drops(log, seed);
  test_committed_not_cancelled(log, seed);
  test_one_outstanding(log, seed);
  test_timeout_and_late_response(log, seed);
  test_quiesced_no_timeout(log, seed);
  test_axi_wait_not_counted(log, seed);
  test_split_stuck_presented(log, seed);
  test_split_stuck_waiting(log, seed);
  test_register_routing(log, seed);
  test_checkpoint_hook(log, seed);
  test_record_secded(log, seed);
  test_replay(log, seed);
  test_replay_corrected(log, seed);
  test_request_word_single(log, seed);
  test_request_word_double(log, seed);
  test_answer_cycle_check(log, seed);
  test_record_retire_and_wait(log, seed);
  test_rsp_wait(log, seed);
  test_split_mode(log, seed);
  test_disarmed_waits(log, seed);
  test_reset_mid_access(log, seed);
  test_reset_one_cycle(log, seed);
  for (uint32_t s = 1; s <= 3; s++) test_random(log, seed * 100 + s, 20000);
  return log.finish("tb_gate");
}
