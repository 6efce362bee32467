#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vcw_core.h"
#include "Vcw_core___024root.h"
#include "verilated.h"

static const uint64_t TCM_BASE = 0x80000000ull;
static const uint64_t TCM_BYTES = 0x20000ull;
static const uint64_t DTCM_BASE = 0x80010000ull;
static const uint64_t DEV_BASE = 0x40000000ull;
static const uint64_t DEV_BYTES = 0x10000ull;
// writes to this device word drive the interrupt and debug request lines
static const uint64_t DEV_IRQ_CTRL = DEV_BASE + 0xF000;
static const uint64_t DEBUG_ADDR = 0x80000800ull;
static const int ARCH_WORDS = 58;
static const int TAP_WORDS = 27;

enum { KIND_NONE = 0, KIND_EXC = 1, KIND_IRQ = 2, KIND_DEBUG = 3 };

struct Event {
  uint64_t pc = 0;
  uint32_t insn = 0;
  uint64_t step = 0;
  int rd = -1;
  uint64_t value = 0;
  bool input_read = false;
  int kind = KIND_NONE;
  int cause = 0;
  uint64_t tval = 0;
  int priv = -1;
};

struct Options {
  std::string image;
  std::string spike_log;
  std::string trace;
  uint64_t tohost = 0;
  uint64_t spike_end = 0;
  uint64_t seed = 1;
  uint64_t max_cycles = 2000000;
  int stall_percent = 20;
  int ckpt_period = 0;
  int rollback_every = 0;
  bool flip_test = false;
  bool async_events = false;
  bool replay = false;
  bool gate = false;
  bool input_hold = false;
  int horizon_percent = 100;
  int boot_hold = 0;
  int freeze_permille = 0;
  int tap_percent = 0;
  uint64_t freeze_reset_at = 0;
};

static std::mt19937_64 rng;
static int percent() { return (int)(rng() % 100); }

// memories
static std::vector<uint8_t> tcm(TCM_BYTES);
static std::vector<uint8_t> dev(DEV_BYTES);

static bool in_tcm(uint64_t a) { return a >= TCM_BASE && a < TCM_BASE + TCM_BYTES; }
static bool in_dev(uint64_t a) { return a >= DEV_BASE && a < DEV_BASE + DEV_BYTES; }

static uint64_t rd64(const std::vector<uint8_t>& m, uint64_t off) {
  uint64_t v = 0;
  for (int i = 7; i >= 0; i--) v = (v << 8) | m[off + i];
  return v;
}

static void wr_bytes(std::vector<uint8_t>& m, uint64_t off, uint64_t data, int bytes) {
  for (int i = 0; i < bytes; i++) m[off + i] = (uint8_t)(data >> (8 * i));
}

static uint64_t rd_bytes(const std::vector<uint8_t>& m, uint64_t off, int bytes) {
  uint64_t v = 0;
  for (int i = bytes - 1; i >= 0; i--) v = (v << 8) | m[off + i];
  return v;
}

static int64_t sext(uint64_t v, int bytes) {
  if (bytes == 8) return (int64_t)v;
  int sh = 64 - 8 * bytes;
  return ((int64_t)(v << sh)) >> sh;
}

static uint64_t amo_apply(int op, uint64_t old, uint64_t src, int bytes) {
  uint64_t mask = bytes == 8 ? ~0ull : 0xffffffffull;
  int64_t so = sext(old & mask, bytes), ss = sext(src & mask, bytes);
  uint64_t uo = old & mask, us = src & mask;
  switch (op) {
    case 1: return src;
    case 2: return old + src;
    case 3: return old ^ src;
    case 4: return old & src;
    case 5: return old | src;
    case 6: return so < ss ? old : src;
    case 7: return so > ss ? old : src;
    case 8: return uo < us ? old : src;
    case 9: return uo > us ? old : src;
  }
  return old;
}

// spike log
static const std::map<std::string, int> trap_causes = {
    {"trap_instruction_address_misaligned", 0}, {"trap_instruction_access_fault", 1},
    {"trap_illegal_instruction", 2},            {"trap_breakpoint", 3},
    {"trap_load_address_misaligned", 4},        {"trap_load_access_fault", 5},
    {"trap_store_address_misaligned", 6},       {"trap_store_access_fault", 7},
    {"trap_user_ecall", 8},                     {"trap_machine_ecall", 11}};

static bool load_spike(const std::string& path, uint64_t tohost, std::vector<Event>& out) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  bool started = false;
  while (std::getline(in, line)) {
    if (line.compare(0, 10, "core   0: ") != 0) continue;
    std::istringstream ls(line.substr(10));
    std::string first;
    ls >> first;
    if (first == "exception") {
      std::string name, epc_word, epc;
      ls >> name >> epc_word >> epc;
      if (!name.empty() && name.back() == ',') name.pop_back();
      Event e;
      e.kind = name.compare(0, 9, "interrupt") == 0 ? KIND_IRQ : KIND_EXC;
      e.cause = trap_causes.count(name) ? trap_causes.at(name) : -1;
      e.pc = strtoull(epc.c_str(), nullptr, 16);
      std::string tline;
      if (std::getline(in, tline)) {
        size_t p = tline.find("tval ");
        if (p != std::string::npos) e.tval = strtoull(tline.c_str() + p + 5, nullptr, 16);
      }
      if (started) out.push_back(e);
      continue;
    }
    if (first != "3" && first != "0") continue;
    std::string pc, insn;
    ls >> pc >> insn;
    Event e;
    e.pc = strtoull(pc.c_str(), nullptr, 16);
    e.insn = (uint32_t)strtoull(insn.c_str() + 1, nullptr, 16);
    e.priv = atoi(first.c_str());
    if (!started && e.pc != TCM_BASE) continue;
    started = true;
    std::string tok;
    bool stop = false;
    while (ls >> tok) {
      if (tok.size() > 1 && tok[0] == 'x' && isdigit((unsigned char)tok[1])) {
        std::string val;
        ls >> val;
        e.rd = atoi(tok.c_str() + 1);
        e.value = strtoull(val.c_str(), nullptr, 16);
      } else if (tok == "mem") {
        std::string addr;
        ls >> addr;
        if (strtoull(addr.c_str(), nullptr, 16) == tohost) stop = true;
      }
    }
    out.push_back(e);
    if (stop) break;
  }
  return true;
}

// counter rule: cycle reads never go backwards, and never move while mcountinhibit.CY stays set
struct CounterRule {
  bool known = false;
  uint64_t bound = 0;
  bool moved = false;
  uint64_t inhibit = 0;
};

static const int CSR_CYCLE = 0xC00;
static const int CSR_MCYCLE = 0xB00;
static const int CSR_MCOUNTINHIBIT = 0x320;

static bool is_counter_read(const Event& e) {
  int csr = (int)(e.insn >> 20);
  return e.kind == KIND_NONE && e.input_read && e.rd > 0 && (csr == CSR_CYCLE || csr == CSR_MCYCLE);
}

static std::string describe(const Event& e) {
  char buf[160];
  if (e.kind != KIND_NONE)
    snprintf(buf, sizeof buf, "trap kind %d cause %d pc %016llx tval %016llx", e.kind, e.cause,
             (unsigned long long)e.pc, (unsigned long long)e.tval);
  else if (e.rd >= 0)
    snprintf(buf, sizeof buf, "pc %016llx insn %08x x%d %016llx%s", (unsigned long long)e.pc, e.insn, e.rd,
             (unsigned long long)e.value, e.input_read ? " (input read)" : "");
  else
    snprintf(buf, sizeof buf, "pc %016llx insn %08x", (unsigned long long)e.pc, e.insn);
  return buf;
}

// testbench state
struct Pending {
  int due;
  uint64_t data;
  bool err;
};

struct Bench {
  Vcw_core* top;
  Options opt;
  uint64_t cycle = 0;
  std::deque<Pending> imem_rsp, dmem_rsp;
  int dev_countdown = -1;
  uint64_t irq_lines = 0;
  std::vector<Event> events;
  bool done = false;
  uint64_t exit_code = 0;
  uint64_t done_cycle = 0;
  uint64_t first_retire_cycle = 0;
  uint64_t regs[32] = {0};
  CounterRule counter;
  CounterRule tap_counter;
  size_t counter_reads = 0;
  // input hold: held like a full replay log, with an interrupt or debug request pending meanwhile
  bool hold = false;
  int hold_cycles = 0;
  uint32_t hold_history = 0;
  int holds = 0;
  int held_taps = 0;
  int input_reads_since_hold = 0;
  bool expect_held_read = false;
  bool request_pending = false;
  uint64_t request_deadline = 0;
  // checkpoint bookkeeping
  int ckpt_wait = -1;
  int freeze_cycles = 0;
  int max_freeze = 0;
  int taps = 0;
  int rollbacks = 0;
  int errors = 0;
  uint64_t tap_words[TAP_WORDS] = {0};
  uint64_t tap_regs[32] = {0};
  size_t tap_events = 0;
  size_t last_rollback_events = 0;
  bool undo_active = false;
  std::vector<std::pair<uint64_t, uint64_t>> undo;  // dtcm word offset and old value
  // freeze and tap requests: inputs are noise while frozen, and the bench's own time stands still
  std::mt19937_64 noise{0x5eed};
  const std::vector<Event>* spike = nullptr;
  bool in_reset = false;
  bool restoring = false;
  int freeze_left = 0;
  int freezes = 0;
  int frozen_cycles = 0;
  int tap_requests = 0;
  int tap_spike_checks = 0;
  int tap_trap_checks = 0;
  int tap_resv_checks = 0;
  bool have_held = false;
  std::vector<uint64_t> held_outputs;
  bool have_held_tap = false;
  uint64_t held_tap[TAP_WORDS] = {0};
  std::map<uint64_t, uint64_t> tap_next_pc;  // step count and pc of the event it names

  void fail(const char* msg) {
    fprintf(stderr, "error at cycle %llu: %s\n", (unsigned long long)cycle, msg);
    errors++;
  }

  // track mcycle writes and mcountinhibit from the retire stream, with the registers before the event
  void check_counter(const Event& e, const uint64_t* before) {
    if (e.kind != KIND_NONE || (e.insn & 0x7f) != 0x73) return;
    int funct3 = (e.insn >> 12) & 7;
    if (funct3 == 0 || funct3 == 4) return;
    int csr = (int)(e.insn >> 20);
    int rs1 = (e.insn >> 15) & 31;
    uint64_t source = funct3 >= 5 ? (uint64_t)rs1 : before[rs1];
    bool writes = (funct3 & 3) == 1 || rs1 != 0;
    if (is_counter_read(e)) {
      counter_reads++;
      if (counter.known && counter.moved && e.value < counter.bound) fail("cycle read went backwards");
      if (counter.known && !counter.moved && e.value != counter.bound)
        fail("cycle read moved while mcountinhibit.CY was set");
      counter.known = true;
      counter.bound = e.value;
      counter.moved = !(counter.inhibit & 1);
    }
    if (csr == CSR_MCYCLE && writes) {
      counter.known = (funct3 & 3) == 1;
      counter.bound = source;
      counter.moved = !(counter.inhibit & 1);
    }
    if (csr == CSR_MCOUNTINHIBIT && writes) {
      if ((funct3 & 3) == 1) counter.inhibit = source;
      else if ((funct3 & 3) == 2) counter.inhibit |= source;
      else counter.inhibit &= ~source;
      counter.inhibit &= 5;
      if (!(counter.inhibit & 1)) counter.moved = true;
    }
  }

  // replay: the next recorded interrupt or debug entry and the next recorded input read
  const std::vector<Event>* recorded = nullptr;
  size_t horizon = 0;

  void drive_replay() {
    // the step count of the core is one ahead of the stream while an event sits on the retire port
    size_t retired = events.size() + (top->ret_valid ? 1 : 0);
    top->replay_active = recorded != nullptr && retired < horizon;
    top->replay_event_valid = 0;
    top->replay_event_step = 0;
    top->replay_event_kind = 0;
    top->replay_event_cause = 0;
    top->replay_read_valid = 0;
    top->replay_read_value = 0;
    if (!top->replay_active) return;
    bool have_event = false, have_read = false;
    size_t end = std::min(recorded->size(), horizon);
    for (size_t i = events.size(); i < end && !(have_event && have_read); i++) {
      const Event& e = (*recorded)[i];
      // an ebreak that enters debug mode is synchronous and is not replayed
      bool asynchronous = e.kind == KIND_IRQ || (e.kind == KIND_DEBUG && e.cause == 3);
      if (!have_event && asynchronous) {
        have_event = true;
        top->replay_event_valid = 1;
        top->replay_event_step = e.step;
        top->replay_event_kind = e.kind == KIND_DEBUG ? 1 : 0;
        top->replay_event_cause = e.cause;
      }
      if (!have_read && e.input_read) {
        have_read = true;
        top->replay_read_valid = 1;
        top->replay_read_value = e.value;
      }
    }
  }

  void log_store(uint64_t off) {
    if (undo_active) undo.push_back({off & ~7ull, rd64(tcm, off & ~7ull)});
  }

  // The freeze is driven as if from a flop, so it changes just after the rising edge. A tap request
  // is combinational and lasts one cycle.
  void step_clock(bool counted = true) {
    top->clk = 1;
    top->eval();
    top->ctl_freeze = next_freeze(!counted);
    top->ctl_tap = 0;
    top->clk = 0;
    top->eval();
    if (counted) cycle++;
  }

  bool next_freeze(bool after_frozen) {
    if (freeze_left > 0) return true;
    if (after_frozen || in_reset || opt.freeze_permille == 0) return false;
    if ((int)(noise() % 1000) >= opt.freeze_permille) return false;
    freeze_left = 1 + (int)(noise() % 16);
    freezes++;
    return true;
  }

  std::vector<uint64_t> outputs() {
    std::vector<uint64_t> v = {
        top->imem_req_valid, top->imem_req_addr, top->dmem_req_valid, top->dmem_req_addr,
        top->dmem_req_size, top->dmem_req_write, top->dmem_req_amo, top->dmem_req_wdata,
        top->dev_req_valid, top->dev_req_addr, top->dev_req_size, top->dev_req_write,
        top->dev_req_wdata, top->dev_req_priv, top->ckpt_hold, top->ckpt_tap_valid,
        top->ret_valid, top->ret_pc, top->ret_insn, top->ret_step,
        top->ret_rd, top->ret_rd_we, top->ret_rd_data, top->ret_input_read,
        top->ret_trap_kind, top->ret_trap_cause, top->ret_trap_tval, top->sig_value,
        top->stat_priv, top->stat_debug_mode, top->stat_wfi, top->stat_idle};
    for (int i = 0; i < TAP_WORDS * 2; i++) v.push_back(top->ckpt_tap_data[i]);
    return v;
  }

  void read_tap(uint64_t* words) {
    for (int w = 0; w < TAP_WORDS; w++)
      words[w] = (uint64_t)top->ckpt_tap_data[2 * w] | ((uint64_t)top->ckpt_tap_data[2 * w + 1] << 32);
  }

  // Raise a tap request in this cycle and check the words against the retire stream, Spike and the
  // checkpoint tap of the same cycle. The event on the retire port is part of the tapped state, and
  // the bench has not counted it yet.
  void tap_request(bool frozen) {
    bool boundary = top->ckpt_tap_valid;
    uint64_t boundary_words[TAP_WORDS];
    read_tap(boundary_words);
    top->ctl_tap = 1;
    top->eval();
    tap_requests++;
    uint64_t w[TAP_WORDS];
    read_tap(w);
    if (!top->ckpt_tap_valid) fail("tap request without tap valid");
    if (boundary && memcmp(w, boundary_words, sizeof w) != 0) fail("tap request differs from the checkpoint tap");
    // a restore in progress writes the state a word at a time
    if (restoring) return;
    if (frozen) {
      if (have_held_tap && memcmp(w, held_tap, sizeof w) != 0) fail("tap moved while frozen");
      memcpy(held_tap, w, sizeof w);
      have_held_tap = true;
    }
    uint64_t step = events.size() + (top->ret_valid ? 1 : 0);
    if (w[2] != step) fail("tap step count differs from the retire stream");
    auto known = tap_next_pc.find(w[2]);
    if (known != tap_next_pc.end() && known->second != w[0]) fail("two taps at one step name different pcs");
    tap_next_pc[w[2]] = w[0];

    // spike gives the pc and privilege of the next event while no asynchronous event has been taken
    bool comparable = spike != nullptr && w[2] < spike->size() && recorded == nullptr;
    for (size_t i = 0; comparable && i <= w[2]; i++)
      if ((*spike)[i].kind == KIND_IRQ) comparable = false;
    for (const Event& e : events) {
      if (!comparable) break;
      if (e.kind == KIND_IRQ || e.kind == KIND_DEBUG || (opt.spike_end && e.pc == opt.spike_end)) comparable = false;
    }
    if (top->ret_valid && (top->ret_trap_kind == KIND_IRQ || top->ret_trap_kind == KIND_DEBUG)) comparable = false;
    if (comparable) {
      const Event& r = (*spike)[w[2]];
      if (r.pc != w[0]) {
        fprintf(stderr, "tap at step %llu: pc %016llx, spike %s\n", (unsigned long long)w[2], (unsigned long long)w[0],
                describe(r).c_str());
        fail("tap pc differs from the next event in spike");
      }
      if (r.kind == KIND_NONE && r.priv >= 0 && (int)(w[1] & 3) != r.priv) fail("tap privilege differs from spike");
      tap_spike_checks++;
    }

    // the event on the retire port: trap entry and reservation
    if (!top->ret_valid) return;
    bool debug_mode = (w[1] >> 2) & 1;
    int kind = top->ret_trap_kind;
    if ((kind == KIND_EXC || kind == KIND_IRQ) && !debug_mode) {
      uint64_t cause = ((uint64_t)(kind == KIND_IRQ) << 63) | top->ret_trap_cause;
      if (w[5] != (top->ret_pc & ~1ull)) fail("tap mepc differs from the trap entry on the retire port");
      if (w[6] != cause) fail("tap mcause differs from the trap entry on the retire port");
      if (w[7] != top->ret_trap_tval) fail("tap mtval differs from the trap entry on the retire port");
      tap_trap_checks++;
    }
    uint32_t insn = top->ret_insn;
    bool amo = kind == KIND_NONE && (insn & 0x7f) == 0x2f;
    int funct5 = insn >> 27;
    if (amo && funct5 == 2) {
      if (!((w[1] >> 3) & 1)) fail("tap reservation not valid after lr");
      if (w[23] != regs[(insn >> 15) & 31]) fail("tap reservation address differs from the lr address");
      tap_resv_checks++;
    } else if (amo && funct5 == 3) {
      if ((w[1] >> 3) & 1) fail("tap reservation still valid after sc");
      tap_resv_checks++;
    }
  }

  // A frozen cycle: every input is noise, nothing is consumed and every output holds.
  void frozen_cycle() {
    top->ctl_halt = noise() & 1;
    top->ctl_flush = noise() & 1;
    top->ctl_input_hold = noise() & 1;
    top->ckpt_req = noise() & 1;
    top->restore_valid = noise() & 1;
    top->restore_index = noise() % 64;
    top->restore_data = noise();
    top->imem_req_ready = noise() & 1;
    top->imem_rsp_valid = noise() & 1;
    top->imem_rsp_data = noise();
    top->imem_rsp_err = noise() & 1;
    top->dmem_req_ready = noise() & 1;
    top->dmem_rsp_valid = noise() & 1;
    top->dmem_rsp_rdata = noise();
    top->dmem_rsp_err = noise() & 1;
    top->dev_rsp_valid = noise() & 1;
    top->dev_rsp_rdata = noise();
    top->dev_rsp_err = noise() & 1;
    top->irq_ext = noise() & 1;
    top->irq_timer = noise() & 1;
    top->irq_soft = noise() & 1;
    top->debug_req = noise() & 1;
    top->mtime = noise();
    top->replay_active = noise() & 1;
    top->replay_event_valid = noise() & 1;
    top->replay_event_step = noise();
    top->replay_event_kind = noise() & 1;
    top->replay_event_cause = noise() % 16;
    top->replay_read_valid = noise() & 1;
    top->replay_read_value = noise();
    top->eval();
    check_held();
    if ((int)(noise() % 100) < opt.tap_percent) tap_request(true);
    freeze_left--;
    frozen_cycles++;
    step_clock(false);
  }

  void check_held() {
    std::vector<uint64_t> now = outputs();
    if (!have_held) {
      held_outputs = now;
      have_held = true;
    } else if (now != held_outputs) {
      fail("an output moved while frozen");
    }
  }

  // one cycle: drive inputs, observe handshakes, clock
  // gate model: a device access forces a checkpoint and is answered only after its tap
  int gate_state = 0;
  int gate_delay = 0;
  bool check_next_pc = false;
  uint64_t next_pc = 0;
  int gate_taps = 0;

  void cycle_once(bool halt, bool flush, bool ckpt, int restore_index, uint64_t restore_data) {
    while (top->ctl_freeze) frozen_cycle();
    bool gate_pulse = false;
    if (opt.gate && top->dev_req_valid && gate_state == 0) {
      gate_state = 1;
      gate_pulse = true;
    }
    top->ctl_halt = halt;
    top->ctl_flush = flush;
    top->ctl_input_hold = hold;
    top->ckpt_req = ckpt || gate_pulse;
    top->restore_valid = restore_index >= 0;
    top->restore_index = restore_index >= 0 ? restore_index : 0;
    top->restore_data = restore_index >= 0 ? restore_data : 0;
    top->imem_req_ready = percent() >= opt.stall_percent;
    top->dmem_req_ready = percent() >= opt.stall_percent;
    top->imem_rsp_valid = 0;
    top->imem_rsp_data = 0;
    top->imem_rsp_err = 0;
    if (!imem_rsp.empty() && imem_rsp.front().due == (int)cycle) {
      top->imem_rsp_valid = 1;
      top->imem_rsp_data = imem_rsp.front().data;
      imem_rsp.pop_front();
    }
    top->dmem_rsp_valid = 0;
    top->dmem_rsp_rdata = 0;
    top->dmem_rsp_err = 0;
    if (!dmem_rsp.empty() && dmem_rsp.front().due == (int)cycle) {
      top->dmem_rsp_valid = 1;
      top->dmem_rsp_rdata = dmem_rsp.front().data;
      top->dmem_rsp_err = dmem_rsp.front().err;
      dmem_rsp.pop_front();
    }
    top->dev_rsp_valid = 0;
    top->dev_rsp_rdata = 0;
    top->dev_rsp_err = 0;
    bool dev_now = false;
    bool gate_open = !opt.gate || (gate_state == 2 && gate_delay == 0);
    if (top->dev_req_valid && dev_countdown < 0 && gate_open) dev_countdown = 1 + (int)(rng() % 6);
    if (dev_countdown == 0) {
      dev_now = true;
      uint64_t a = top->dev_req_addr;
      int bytes = 1 << top->dev_req_size;
      top->dev_rsp_valid = 1;
      if (!in_dev(a)) {
        top->dev_rsp_err = 1;
      } else if (top->dev_req_write) {
        wr_bytes(dev, a - DEV_BASE, top->dev_req_wdata, bytes);
        if (a == DEV_IRQ_CTRL) irq_lines = top->dev_req_wdata;
      } else {
        top->dev_rsp_rdata = rd64(dev, (a - DEV_BASE) & ~7ull);
      }
    }
    top->irq_soft = (irq_lines >> 0) & 1;
    top->irq_timer = (irq_lines >> 1) & 1;
    top->irq_ext = (irq_lines >> 2) & 1;
    top->debug_req = (irq_lines >> 3) & 1;
    top->mtime = cycle / 4;
    drive_replay();
    top->eval();

    // the first cycle after a freeze shows the outputs of the frozen cycles
    if (have_held) {
      check_held();
      have_held = false;
      have_held_tap = false;
    }

    // every tap names the next instruction to retire
    if (top->ckpt_tap_valid) {
      check_next_pc = true;
      next_pc = (uint64_t)top->ckpt_tap_data[0] | ((uint64_t)top->ckpt_tap_data[1] << 32);
      if (gate_state == 1) {
        gate_state = 2;
        gate_delay = 4;
        gate_taps++;
      }
    }
    if (gate_state == 2 && gate_delay > 0) gate_delay--;

    // fetch
    if (top->imem_req_valid && top->imem_req_ready) {
      uint64_t a = top->imem_req_addr;
      Pending p{(int)cycle + 2, 0, false};
      if (a & 7) fail("misaligned fetch request");
      if (in_tcm(a)) p.data = rd64(tcm, a - TCM_BASE);
      else p.err = true;
      imem_rsp.push_back(p);
    }
    // data
    if (top->dmem_req_valid && top->dmem_req_ready) {
      uint64_t a = top->dmem_req_addr;
      int bytes = 1 << top->dmem_req_size;
      int amo = top->dmem_req_amo;
      if (!in_tcm(a) || (a & (bytes - 1))) fail("bad data request address");
      uint64_t off = a - TCM_BASE;
      if (top->dmem_req_write && amo == 0) {
        if (a < DTCM_BASE) fail("store to itcm reached the port");
        log_store(off);
        wr_bytes(tcm, off, top->dmem_req_wdata, bytes);
        if (a == opt.tohost && top->dmem_req_wdata != 0 && !done) {
          done = true;
          exit_code = top->dmem_req_wdata;
          done_cycle = cycle;
        }
      } else if (amo != 0) {
        uint64_t word = rd64(tcm, off & ~7ull);
        uint64_t old = rd_bytes(tcm, off, bytes);
        log_store(off);
        wr_bytes(tcm, off, amo_apply(amo, old, top->dmem_req_wdata, bytes), bytes);
        dmem_rsp.push_back({(int)cycle + 2, word, false});
      } else {
        dmem_rsp.push_back({(int)cycle + 2, rd64(tcm, off & ~7ull), false});
      }
    }
    if ((int)(noise() % 100) < opt.tap_percent) tap_request(false);

    // retire
    if (top->ret_valid) {
      Event e;
      e.pc = top->ret_pc;
      e.insn = top->ret_insn;
      e.step = top->ret_step;
      e.kind = top->ret_trap_kind;
      e.cause = top->ret_trap_cause;
      e.tval = top->ret_trap_tval;
      e.input_read = top->ret_input_read;
      if (top->ret_rd_we) {
        e.rd = top->ret_rd;
        e.value = top->ret_rd_data;
      }
      check_counter(e, regs);
      if (e.rd >= 0) regs[e.rd] = e.value;
      if (e.step != events.size()) fail("step count does not follow the retire stream");
      auto named = tap_next_pc.find(e.step);
      if (named != tap_next_pc.end() && named->second != e.pc) fail("event is not at the pc a tap named");
      tap_next_pc.erase(tap_next_pc.begin(), tap_next_pc.upper_bound(e.step));
      if (check_next_pc && e.pc != next_pc) fail("first event after a tap is not at the tapped pc");
      check_next_pc = false;
      // the hold history holds the input in the two previous cycles, when writeback and memory decided
      if (e.input_read && (hold_history & 1)) fail("input read retired while the input hold was high");
      if ((e.kind == KIND_IRQ || e.kind == KIND_DEBUG) && (hold_history & 2))
        fail("interrupt or debug entry taken while the input hold was high");
      if (expect_held_read && !e.input_read) fail("first event after a tap under the input hold is not the held read");
      expect_held_read = false;
      if (e.input_read) input_reads_since_hold++;
      if (e.kind == KIND_IRQ || e.kind == KIND_DEBUG) request_pending = false;
      if (events.empty()) first_retire_cycle = cycle;
      events.push_back(e);
    }
    step_clock();
    hold_history = (hold_history << 1) | (hold ? 1u : 0u);
    if (dev_now) {
      dev_countdown = -1;
      gate_state = 0;
    }
    else if (dev_countdown > 0) dev_countdown--;
  }

  // Freeze a running core and reset it under the freeze. The core clears at once, stays cleared
  // while the freeze lasts, and then boots as after any reset. Reset and freeze are released just
  // after a rising edge, as flops would release them.
  void reset_frozen(int extra_hold) {
    in_reset = true;
    top->clk = 1;
    top->eval();
    top->ctl_freeze = 1;
    top->clk = 0;
    top->eval();
    top->rst_n = 0;
    top->eval();
    if (top->ret_valid || top->imem_req_valid || top->dmem_req_valid || top->dev_req_valid || top->ckpt_hold ||
        top->ckpt_tap_valid || top->sig_value)
      fail("reset under a freeze did not clear the outputs");
    std::vector<uint64_t> cleared = outputs();
    for (int i = 0; i < 8; i++) {
      top->clk = 1;
      top->eval();
      if (i == 3) top->rst_n = 1;
      if (i == 7) top->ctl_freeze = 0;
      top->clk = 0;
      top->eval();
      if (i < 7 && outputs() != cleared) fail("an output left its reset value while frozen");
    }
    for (int i = 0; i < 8 + extra_hold; i++) cycle_once(true, false, false, -1, 0);
    in_reset = false;
  }

  void reset(int extra_hold) {
    in_reset = true;
    top->rst_n = 0;
    top->clk = 0;
    top->cfg_boot_addr = TCM_BASE;
    top->cfg_debug_addr = DEBUG_ADDR;
    top->cfg_hart_id = 0;
    top->cfg_split = 0;
    top->eval();
    for (int i = 0; i < 4; i++) step_clock();
    top->rst_n = 1;
    top->eval();
    for (int i = 0; i < 8 + extra_hold; i++) cycle_once(true, false, false, -1, 0);
    in_reset = false;
  }

  // raise the hold after an input read retires, request a checkpoint while it is held, then release
  void input_hold_step() {
    static const int HOLD_CYCLES = 60;
    static const int HOLD_CKPT_AT = 40;
    if (!hold) {
      if (request_pending && cycle > request_deadline) {
        fail("interrupt or debug request not taken after the input hold");
        request_pending = false;
      }
      if (!request_pending && top->ret_valid && top->ret_input_read && input_reads_since_hold >= 6) {
        hold = true;
        hold_cycles = 0;
        holds++;
        input_reads_since_hold = 0;
        irq_lines = (holds % 2) ? 1 : 8;
        request_pending = true;
      }
      cycle_once(false, false, false, -1, 0);
      return;
    }
    hold_cycles++;
    if (hold_cycles == HOLD_CKPT_AT) {
      checkpoint(holds % 3 == 0);
      return;
    }
    if (hold_cycles >= HOLD_CYCLES) {
      hold = false;
      request_deadline = cycle + 60;
    }
    cycle_once(false, false, false, -1, 0);
  }

  // pulse a checkpoint request, check the freeze, optionally roll back to the tap
  void checkpoint(bool rollback) {
    cycle_once(false, false, true, -1, 0);
    int held = 0;
    bool tapped = false;
    for (int i = 0; i < 40 && !tapped; i++) {
      if (top->ckpt_hold) held++;
      if (top->ckpt_tap_valid) {
        tapped = true;
        if (!top->ckpt_hold) fail("tap valid without hold");
        for (int w = 0; w < TAP_WORDS; w++) {
          tap_words[w] = 0;
          for (int k = 0; k < 2; k++) tap_words[w] |= (uint64_t)top->ckpt_tap_data[2 * w + k] << (32 * k);
        }
        if (tap_words[2] != events.size()) fail("tap step count differs from the retire stream");
        if (hold) {
          expect_held_read = true;
          held_taps++;
        }
        memcpy(tap_regs, regs, sizeof regs);
        tap_counter = counter;
        tap_events = events.size();
        taps++;
        undo.clear();
        undo_active = rollback && events.size() > last_rollback_events;
        cycle_once(false, false, false, -1, 0);
        if (top->ckpt_tap_valid) fail("tap valid for more than one cycle");
        break;
      }
      if (done) return;
      cycle_once(false, false, false, -1, 0);
    }
    if (!tapped) {
      fail("no state tap within 40 cycles of the request");
      return;
    }
    if (held > max_freeze) max_freeze = held;
    if (held > 8) fail("checkpoint freeze longer than 8 cycles");
    // a rollback needs progress since the previous one, or a long instruction never completes
    if (!rollback || tap_events <= last_rollback_events) return;

    // run a little, then halt, drain, flush and restore the tapped state
    int run = (int)(rng() % 30);
    for (int i = 0; i < run && !done; i++) cycle_once(false, false, false, -1, 0);
    if (done) return;
    int quiet = 0;
    for (int i = 0; i < 200 && quiet < 6; i++) {
      cycle_once(true, false, false, -1, 0);
      quiet = (top->stat_idle && !top->dev_req_valid && !top->dmem_req_valid && imem_rsp.empty() &&
               dmem_rsp.empty()) ? quiet + 1 : 0;
    }
    if (done) return;
    if (quiet < 6) {
      auto* r = top->rootp;
      fprintf(stderr, "drain state: de %d em %d mw %d mw_wfi %d dreq %d dev %d fetch %d\n",
              r->cw_core__DOT__de_valid, r->cw_core__DOT__u_mem__DOT__em_valid, r->cw_core__DOT__u_wb__DOT__mw_valid,
              r->cw_core__DOT__u_wb__DOT__mw_wfi, r->cw_core__DOT__u_mem__DOT__u_lsu__DOT__dreq_valid_q, r->cw_core__DOT__u_mem__DOT__u_lsu__DOT__dev_valid_q,
              r->cw_core__DOT__fetch_busy);
      fprintf(stderr, "w: pc %llx exc %d load %d got %d amo %d acc %d write %d csr %d; m: pc %llx exc %d load %d tcm %d issued %d acc %d\n",
              (unsigned long long)r->cw_core__DOT__u_wb__DOT__mw_pc, r->cw_core__DOT__u_wb__DOT__mw_exc, r->cw_core__DOT__u_wb__DOT__mw_load_tcm,
              r->cw_core__DOT__u_wb__DOT__mw_got, r->cw_core__DOT__u_wb__DOT__mw_amo, r->cw_core__DOT__u_wb__DOT__mw_amo_accepted,
              r->cw_core__DOT__u_wb__DOT__mw_write_tcm, r->cw_core__DOT__u_wb__DOT__mw_csr, (unsigned long long)r->cw_core__DOT__u_mem__DOT__em_pc,
              r->cw_core__DOT__u_mem__DOT__em_exc, r->cw_core__DOT__u_mem__DOT__em_load, r->cw_core__DOT__u_mem__DOT__em_tcm,
              r->cw_core__DOT__u_mem__DOT__em_issued, r->cw_core__DOT__u_mem__DOT__em_accepted);
      fail("core did not drain under halt");
      return;
    }
    if (top->ret_valid) fail("retire while halted and idle");
    restoring = true;
    cycle_once(true, true, false, -1, 0);
    // the flush drops any device access the gate model still holds
    gate_state = 0;
    dev_countdown = -1;
    cycle_once(true, false, false, 0, tap_words[0]);
    for (int r = 1; r < 32; r++) cycle_once(true, false, false, r, tap_regs[r]);
    for (int w = 1; w < TAP_WORDS; w++) cycle_once(true, false, false, 31 + w, tap_words[w]);
    for (auto it = undo.rbegin(); it != undo.rend(); ++it) wr_bytes(tcm, it->first, it->second, 8);
    undo.clear();
    undo_active = false;
    events.resize(tap_events);
    tap_next_pc.clear();
    restoring = false;
    memcpy(regs, tap_regs, sizeof regs);
    counter = tap_counter;
    rollbacks++;
    last_rollback_events = tap_events;
    check_next_pc = true;
    next_pc = tap_words[0];
    cycle_once(false, false, false, -1, 0);
  }
};

static void flip_test(Bench& b);

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options opt;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto val = [&](const char* key) -> const char* {
      size_t n = strlen(key);
      return a.compare(0, n, key) == 0 ? a.c_str() + n : nullptr;
    };
    if (auto v = val("+image=")) opt.image = v;
    else if (auto v = val("+spike=")) opt.spike_log = v;
    else if (auto v = val("+trace=")) opt.trace = v;
    else if (auto v = val("+tohost=")) opt.tohost = strtoull(v, nullptr, 16);
    else if (auto v = val("+spike_end=")) opt.spike_end = strtoull(v, nullptr, 16);
    else if (auto v = val("+seed=")) opt.seed = strtoull(v, nullptr, 10);
    else if (auto v = val("+stall=")) opt.stall_percent = atoi(v);
    else if (auto v = val("+ckpt=")) opt.ckpt_period = atoi(v);
    else if (auto v = val("+rollback=")) opt.rollback_every = atoi(v);
    else if (auto v = val("+max=")) opt.max_cycles = strtoull(v, nullptr, 10);
    else if (a == "+flip") opt.flip_test = true;
    else if (a == "+async") opt.async_events = true;
    else if (a == "+replay") opt.replay = true;
    else if (a == "+gate") opt.gate = true;
    else if (a == "+input_hold") opt.input_hold = true;
    else if (auto v = val("+horizon=")) opt.horizon_percent = atoi(v);
    else if (auto v = val("+boot_hold=")) opt.boot_hold = atoi(v);
    else if (auto v = val("+freeze=")) opt.freeze_permille = atoi(v);
    else if (auto v = val("+tap=")) opt.tap_percent = atoi(v);
    else if (auto v = val("+freeze_reset=")) opt.freeze_reset_at = strtoull(v, nullptr, 10);
  }
  rng.seed(opt.seed);

  std::ifstream img(opt.image, std::ios::binary);
  if (!img) {
    fprintf(stderr, "cannot read image %s\n", opt.image.c_str());
    return 2;
  }
  img.read((char*)tcm.data(), TCM_BYTES);

  std::vector<Event> reference;
  bool have_reference = !opt.spike_log.empty() && load_spike(opt.spike_log, opt.tohost, reference);

  Bench b;
  b.top = new Vcw_core;
  b.opt = opt;
  if (have_reference) b.spike = &reference;
  b.reset(opt.boot_hold);

  // run part of the program, then reset the core under a freeze and run the program again
  if (opt.freeze_reset_at) {
    while (!b.done && b.cycle < opt.freeze_reset_at) b.cycle_once(false, false, false, -1, 0);
    Bench r;
    r.top = b.top;
    r.opt = opt;
    r.spike = b.spike;
    r.errors = b.errors;
    if (b.done) r.fail("program ended before the reset under a freeze");
    img.clear();
    img.seekg(0);
    std::fill(tcm.begin(), tcm.end(), 0);
    std::fill(dev.begin(), dev.end(), 0);
    img.read((char*)tcm.data(), TCM_BYTES);
    r.reset_frozen(opt.boot_hold);
    b = r;
  }

  if (opt.flip_test) {
    flip_test(b);
    printf("%s: flip test %s\n", opt.image.c_str(), b.errors ? "FAIL" : "PASS");
    return b.errors ? 1 : 0;
  }

  int ckpt_count = 0;
  while (!b.done && b.cycle < opt.max_cycles) {
    if (opt.input_hold) {
      b.input_hold_step();
      continue;
    }
    if (opt.ckpt_period && b.cycle % opt.ckpt_period == 0) {
      ckpt_count++;
      b.checkpoint(opt.rollback_every && ckpt_count % opt.rollback_every == 0);
      continue;
    }
    b.cycle_once(false, false, false, -1, 0);
  }
  // let the store that ends the program retire
  for (int i = 0; i < 20; i++) b.cycle_once(false, false, false, -1, 0);

  // run the program again from reset with every interrupt, debug entry and input read replayed
  if (opt.replay && b.done) {
    std::vector<Event> recorded = b.events;
    b.top->final();
    delete b.top;
    img.clear();
    img.seekg(0);
    std::fill(tcm.begin(), tcm.end(), 0);
    std::fill(dev.begin(), dev.end(), 0);
    img.read((char*)tcm.data(), TCM_BYTES);
    Bench r;
    r.top = new Vcw_core;
    r.opt = opt;
    r.recorded = &recorded;
    r.horizon = recorded.size() * (size_t)opt.horizon_percent / 100;
    // the replay run leaves boot hold earlier, so its own counter runs behind the recorded reads
    r.reset(0);
    while (!r.done && r.cycle < opt.max_cycles) r.cycle_once(false, false, false, -1, 0);
    for (int i = 0; i < 20; i++) r.cycle_once(false, false, false, -1, 0);
    size_t n = std::min(recorded.size(), r.events.size());
    size_t async_events = 0;
    size_t replayed_counter_reads = 0;
    for (size_t i = 0; i < n; i++) {
      const Event& x = recorded[i];
      const Event& y = r.events[i];
      bool replayed = i < r.horizon;
      // past the horizon input reads are live and interrupts may land elsewhere
      if (!replayed && (x.kind == KIND_IRQ || x.kind == KIND_DEBUG || y.kind == KIND_IRQ || y.kind == KIND_DEBUG))
        break;
      if (x.kind == KIND_IRQ || (x.kind == KIND_DEBUG && x.cause == 3)) async_events++;
      if (replayed && is_counter_read(x)) {
        replayed_counter_reads++;
        if (y.value != x.value) {
          fprintf(stderr, "replayed cycle read at event %zu returned %016llx, recorded %016llx\n", i,
                  (unsigned long long)y.value, (unsigned long long)x.value);
          b.errors++;
        }
      }
      bool same_value = x.value == y.value || (!replayed && x.input_read);
      if (x.pc != y.pc || x.kind != y.kind || x.cause != y.cause || x.rd != y.rd || !same_value ||
          x.step != y.step || x.insn != y.insn) {
        fprintf(stderr, "replay differs at event %zu\n  first:  %s\n  replay: %s\n", i, describe(x).c_str(),
                describe(y).c_str());
        b.errors++;
        break;
      }
    }
    // both runs end in the same idle loop, whose length after the final store depends on timing
    if (!r.done || r.exit_code != 1) {
      fprintf(stderr, "replay run did not pass\n");
      b.errors++;
    }
    printf("replay: %zu events, horizon %zu, %zu asynchronous events and %zu cycle reads replayed, %zu cycle reads\n",
           r.events.size(), r.horizon, async_events, replayed_counter_reads, r.counter_reads);
    b.errors += r.errors;
    b.top = r.top;
  }

  if (!opt.trace.empty()) {
    FILE* f = fopen(opt.trace.c_str(), "w");
    for (auto& e : b.events) fprintf(f, "%llu %s\n", (unsigned long long)e.step, describe(e).c_str());
    fclose(f);
  }

  int status = 0;
  if (!b.done) {
    fprintf(stderr, "timeout after %llu cycles\n", (unsigned long long)b.cycle);
    status = 1;
  } else if (b.exit_code != 1) {
    fprintf(stderr, "program reported failure code %llu\n", (unsigned long long)(b.exit_code >> 1));
    status = 1;
  }

  // compare with spike up to the end of its log, or up to the first asynchronous event
  size_t compared = 0;
  if (!opt.spike_log.empty()) {
    std::vector<Event> ref;
    if (!load_spike(opt.spike_log, opt.tohost, ref) || ref.empty()) {
      fprintf(stderr, "spike log missing or empty\n");
      status = 1;
    }
    size_t i = 0;
    for (; i < ref.size() && i < b.events.size(); i++) {
      const Event& m = b.events[i];
      const Event& r = ref[i];
      if (m.kind == KIND_IRQ || m.kind == KIND_DEBUG || r.kind == KIND_IRQ) break;
      if (opt.spike_end && m.pc == opt.spike_end) break;
      bool same = m.pc == r.pc && m.kind == r.kind;
      if (same && m.kind == KIND_EXC) same = m.cause == r.cause && m.tval == r.tval;
      if (same && m.kind == KIND_NONE) {
        same = m.insn == r.insn && m.rd == r.rd;
        if (same && !m.input_read) same = m.value == r.value;
      }
      if (!same) {
        fprintf(stderr, "mismatch at event %zu\n  core:  %s\n  spike: %s\n", i, describe(m).c_str(),
                describe(r).c_str());
        status = 1;
        break;
      }
      compared++;
    }
    bool async_stop = (i < ref.size() && ref[i].kind == KIND_IRQ) ||
                      (i < b.events.size() && (b.events[i].kind == KIND_IRQ || b.events[i].kind == KIND_DEBUG ||
                                               (opt.spike_end && b.events[i].pc == opt.spike_end)));
    if (status == 0 && !async_stop && compared < ref.size()) {
      fprintf(stderr, "core retired %zu events, spike %zu\n", b.events.size(), ref.size());
      status = 1;
    }
  }
  if ((opt.freeze_permille && b.freezes == 0) || (opt.tap_percent && b.tap_requests == 0)) {
    fprintf(stderr, "no freeze or no tap request was made\n");
    status = 1;
  }
  if (b.errors) status = 1;

  uint64_t span = b.done_cycle - b.first_retire_cycle;
  if (opt.input_hold && (b.holds == 0 || b.held_taps == 0)) {
    fprintf(stderr, "input hold: %d holds, %d taps under a hold\n", b.holds, b.held_taps);
    status = 1;
  }
  printf("%s: %s, %zu events, %zu compared, %llu cycles, cpi %.3f, taps %d, rollbacks %d, max freeze %d, device taps %d\n",
         opt.image.c_str(), status ? "FAIL" : "PASS", b.events.size(), compared, (unsigned long long)span,
         b.events.empty() ? 0.0 : (double)span / (double)b.events.size(), b.taps, b.rollbacks, b.max_freeze,
         b.gate_taps);
  if (opt.input_hold) printf("input hold: %d holds, %d taps under a hold\n", b.holds, b.held_taps);
  if (opt.freeze_permille || opt.tap_percent)
    printf("freeze: %d freezes, %d frozen cycles, %d tap requests, %d checked against spike, %d trap entries, "
           "%d reservations\n",
           b.freezes, b.frozen_cycles, b.tap_requests, b.tap_spike_checks, b.tap_trap_checks, b.tap_resv_checks);
  b.top->final();
  delete b.top;
  return status;
}

// flip every architectural state bit while the core is halted and check that the signature moves
static void flip_test(Bench& b) {
  auto* r = b.top->rootp;
  for (int i = 0; i < 200 && !b.done; i++) b.cycle_once(false, false, false, -1, 0);
  for (int i = 0; i < 20; i++) b.cycle_once(true, false, false, -1, 0);
  r->cw_core__DOT__u_csr__DOT__inhibit_cy_q = 1;
  for (int i = 0; i < 3; i++) b.cycle_once(true, false, false, -1, 0);

  std::vector<std::pair<std::string, std::vector<uint64_t*>>> words;
  std::vector<std::pair<std::string, std::pair<void*, int>>> fields;
  auto add = [&](const char* name, void* p, int bits) { fields.push_back({name, {p, bits}}); };
  for (int g = 1; g < 32; g++) add("gpr", &r->cw_core__DOT__u_regfile__DOT__rf_gpr[g - 1], 64);
  add("pc", &r->cw_core__DOT__u_csr__DOT__pc_q, 64);
  add("priv", &r->cw_core__DOT__u_csr__DOT__priv_q, 2);
  add("debug", &r->cw_core__DOT__u_csr__DOT__debug_q, 1);
  add("mie_bit", &r->cw_core__DOT__u_csr__DOT__mie_bit_q, 1);
  add("mpie", &r->cw_core__DOT__u_csr__DOT__mpie_q, 1);
  add("mpp", &r->cw_core__DOT__u_csr__DOT__mpp_q, 2);
  add("mprv", &r->cw_core__DOT__u_csr__DOT__mprv_q, 1);
  add("tw", &r->cw_core__DOT__u_csr__DOT__tw_q, 1);
  add("mtvec", &r->cw_core__DOT__u_csr__DOT__mtvec_q, 64);
  add("mepc", &r->cw_core__DOT__u_csr__DOT__mepc_q, 64);
  add("mcause", &r->cw_core__DOT__u_csr__DOT__mcause_q, 64);
  add("mtval", &r->cw_core__DOT__u_csr__DOT__mtval_q, 64);
  add("mscratch", &r->cw_core__DOT__u_csr__DOT__mscratch_q, 64);
  add("mie", &r->cw_core__DOT__u_csr__DOT__mie_q, 64);
  add("mcounteren", &r->cw_core__DOT__u_csr__DOT__mcounteren_q, 3);
  add("inhibit_ir", &r->cw_core__DOT__u_csr__DOT__inhibit_ir_q, 1);
  add("pmpcfg", &r->cw_core__DOT__u_csr__DOT__pmpcfg_q, 64);
  for (int p = 0; p < 8; p++) add("pmpaddr", &r->cw_core__DOT__u_csr__DOT__pmpaddr_q[p], 54);
  add("mcycle", &r->cw_core__DOT__u_csr__DOT__mcycle_q, 64);
  add("minstret", &r->cw_core__DOT__u_csr__DOT__minstret_q, 64);
  add("step", &r->cw_core__DOT__u_csr__DOT__step_q, 64);
  add("resv_valid", &r->cw_core__DOT__u_csr__DOT__resv_valid_q, 1);
  add("resv_addr", &r->cw_core__DOT__u_csr__DOT__resv_addr_q, 64);
  add("ebreakm", &r->cw_core__DOT__u_csr__DOT__dcsr_ebreakm_q, 1);
  add("ebreaku", &r->cw_core__DOT__u_csr__DOT__dcsr_ebreaku_q, 1);
  add("dcsr_cause", &r->cw_core__DOT__u_csr__DOT__dcsr_cause_q, 3);
  add("dcsr_prv", &r->cw_core__DOT__u_csr__DOT__dcsr_prv_q, 2);
  add("dpc", &r->cw_core__DOT__u_csr__DOT__dpc_q, 64);
  add("dscratch0", &r->cw_core__DOT__u_csr__DOT__dscratch0_q, 64);

  uint64_t base = b.top->sig_value;
  int flips = 0;
  for (auto& f : fields) {
    for (int bit = 0; bit < f.second.second; bit++) {
      auto toggle = [&]() {
        if (f.second.second > 32) *(uint64_t*)f.second.first ^= 1ull << bit;
        else if (f.second.second > 8) *(uint32_t*)f.second.first ^= 1u << bit;
        else *(uint8_t*)f.second.first ^= (uint8_t)(1u << bit);
      };
      toggle();
      b.cycle_once(true, false, false, -1, 0);
      if (b.top->sig_value == base) {
        fprintf(stderr, "signature unchanged by %s bit %d\n", f.first.c_str(), bit);
        b.errors++;
      }
      toggle();
      b.cycle_once(true, false, false, -1, 0);
      if (b.top->sig_value != base) {
        fprintf(stderr, "signature not restored after %s bit %d\n", f.first.c_str(), bit);
        b.errors++;
      }
      flips++;
    }
  }
  printf("flipped %d state bits\n", flips);
}
