#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcw_core_leaf_tb.h"
#include "leaf_ref.h"
#include "verilated.h"

namespace {

struct Stats {
  long checks = 0;
  long failures = 0;
};

Stats g_mul, g_div, g_pmp, g_rvc;

void fail(Stats& s, const char* unit, const std::string& what) {
  s.failures++;
  if (s.failures <= 20) std::printf("FAIL %s: %s\n", unit, what.c_str());
}

std::string hex(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "%016llx", (unsigned long long)v);
  return buf;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : ctx(context), top(new Vcw_core_leaf_tb{context}) {
    top->clk = 0;
    top->rst_n = 0;
    idle_inputs();
    top->eval();
    for (int i = 0; i < 3; i++) tick();
    top->rst_n = 1;
    top->eval();
  }
  ~Bench() { top->final(); }

  void idle_inputs() {
    top->mul_flush = 0;
    top->mul_start = 0;
    top->div_flush = 0;
    top->div_start = 0;
  }

  void tick() {
    ctx->timeInc(1);
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    cycle++;
  }

  VerilatedContext* ctx;
  std::unique_ptr<Vcw_core_leaf_tb> top;
  long cycle = 0;
};

// operand sources
std::vector<uint64_t> corner_values() {
  std::vector<uint64_t> v = {
      0, 1, 2, 3, 7, 10, ~0ull, ~0ull - 1, (uint64_t)-7ll, (uint64_t)-10ll,
      0x8000000000000000ull, 0x7fffffffffffffffull, 0x8000000000000001ull,
      0x00000000ffffffffull, 0x0000000080000000ull, 0x000000007fffffffull,
      0xffffffff80000000ull, 0xffffffff7fffffffull, 0x0000000100000000ull,
      0xaaaaaaaaaaaaaaaaull, 0x5555555555555555ull, 0x000000000000ffffull,
      0x00000000ffff0000ull, 0xffffffffffff0001ull};
  for (int k = 2; k < 64; k += 5) v.push_back(1ull << k);
  return v;
}

uint64_t random_operand(std::mt19937_64& rng, const std::vector<uint64_t>& corners) {
  switch (rng() % 6) {
    case 0:
      return corners[rng() % corners.size()];
    case 1:
      return rng() & 0xffff;
    case 2:
      return ref::sext32(rng());
    case 3:
      return (uint64_t)-(int64_t)(rng() & 0xff);
    case 4:
      return rng() >> (rng() % 64);
    default:
      return rng();
  }
}

// multiplier: done exactly 3 cycles after an unflushed start
struct MulExpect {
  uint64_t value;
  int op;
  bool word;
  uint64_t a;
  uint64_t b;
};

void run_mul(Bench& bench, std::mt19937_64& rng) {
  auto* top = bench.top.get();
  const auto corners = corner_values();
  std::map<long, MulExpect> pending;

  auto check_outputs = [&]() {
    auto it = pending.find(bench.cycle);
    g_mul.checks++;
    if (it == pending.end()) {
      if (top->mul_done || top->mul_result != 0) {
        fail(g_mul, "mul", "unexpected done or non-zero result at cycle " +
                               std::to_string(bench.cycle) + " result " + hex(top->mul_result));
      }
      return;
    }
    const MulExpect& e = it->second;
    if (!top->mul_done || top->mul_result != e.value) {
      fail(g_mul, "mul",
           "op " + std::to_string(e.op) + " word " + std::to_string(e.word) + " a " + hex(e.a) +
               " b " + hex(e.b) + " expected " + hex(e.value) + " got done " +
               std::to_string(top->mul_done) + " result " + hex(top->mul_result));
    }
    pending.erase(it);
  };

  auto drive = [&](bool start, bool flush, int op, bool word, uint64_t a, uint64_t b) {
    check_outputs();
    top->mul_start = start;
    top->mul_flush = flush;
    top->mul_op = op;
    top->mul_word = word;
    top->mul_a = a;
    top->mul_b = b;
    if (flush) {
      for (long c = bench.cycle + 1; c <= bench.cycle + 3; c++) pending.erase(c);
    } else if (start) {
      pending[bench.cycle + 3] = MulExpect{ref::mul(op, word, a, b), op, word, a, b};
    }
    bench.tick();
  };

  auto drain = [&]() {
    for (int i = 0; i < 4; i++) drive(false, false, 0, false, 0, 0);
  };

  // corner pairs, a start every cycle
  for (int variant = 0; variant < 5; variant++) {
    int op = variant < 4 ? variant : 0;
    bool word = variant == 4;
    for (uint64_t a : corners)
      for (uint64_t b : corners) drive(true, false, op, word, a, b);
  }
  drain();

  // random ops with bubbles and flushes
  for (int i = 0; i < 200000; i++) {
    int op = rng() % 4;
    bool word = op == 0 && (rng() % 3 == 0);
    bool start = rng() % 10 < 7;
    bool flush = rng() % 25 == 0;
    uint64_t a = random_operand(rng, corners);
    uint64_t b = random_operand(rng, corners);
    drive(start, flush, op, word, start ? a : rng(), start ? b : rng());
  }
  drain();

  // reset in mid-traffic with a start held during it, then a start right after
  for (int round = 0; round < 50; round++) {
    int run = 1 + rng() % 6;
    for (int i = 0; i < run; i++) drive(true, false, rng() % 4, false, rng(), rng());
    check_outputs();
    top->mul_start = 1;
    top->mul_op = 0;
    top->mul_a = rng();
    top->mul_b = rng();
    top->rst_n = 0;
    top->eval();
    pending.clear();
    g_mul.checks++;
    if (top->mul_done || top->mul_result != 0) fail(g_mul, "mul", "outputs not cleared in reset");
    bench.tick();
    top->rst_n = 1;
    top->eval();
    drive(true, false, 1, false, 0x8000000000000000ull, 3);
    drain();
  }
}

// divider: iterative, latency set by the operand width
void run_div(Bench& bench, std::mt19937_64& rng) {
  auto* top = bench.top.get();
  const auto corners = corner_values();
  const int latency_double = 66;
  const int latency_word = 34;

  // Issues one operation and follows it to done or to the abort. Returns false
  // when the operation was aborted by flush or reset.
  auto run_one = [&](int op, bool word, uint64_t a, uint64_t b, int abort_at, bool abort_reset) {
    std::string tag = "op " + std::to_string(op) + " word " + std::to_string(word) + " a " +
                      hex(a) + " b " + hex(b);
    g_div.checks++;
    if (top->div_busy || top->div_done) fail(g_div, "div", "busy before start, " + tag);
    top->div_start = 1;
    top->div_op = op;
    top->div_word = word;
    top->div_a = a;
    top->div_b = b;
    top->div_flush = abort_at == 0;
    bench.tick();
    top->div_start = 0;
    top->div_flush = 0;
    top->div_a = rng();
    top->div_b = rng();
    if (abort_at == 0) {
      g_div.checks++;
      if (top->div_busy) fail(g_div, "div", "start with flush was accepted, " + tag);
      return;
    }
    const int latency = word ? latency_word : latency_double;
    const uint64_t expected = ref::div(op, word, a, b);
    for (int t = 1; t <= latency; t++) {
      g_div.checks++;
      bool done_now = t == latency;
      if (!top->div_busy) fail(g_div, "div", "busy dropped at " + std::to_string(t) + ", " + tag);
      if (top->div_done != done_now || (!done_now && top->div_result != 0)) {
        fail(g_div, "div", "done or result wrong at " + std::to_string(t) + ", " + tag);
      }
      if (done_now && top->div_result != expected) {
        fail(g_div, "div", tag + " expected " + hex(expected) + " got " + hex(top->div_result));
      }
      if (t == abort_at) {
        if (abort_reset) {
          top->div_start = 1;
          top->rst_n = 0;
          top->eval();
          g_div.checks++;
          if (top->div_busy || top->div_done || top->div_result != 0) {
            fail(g_div, "div", "outputs not cleared in reset, " + tag);
          }
          bench.tick();
          top->div_start = 0;
          top->rst_n = 1;
          top->eval();
        } else {
          top->div_flush = 1;
          bench.tick();
          top->div_flush = 0;
        }
        g_div.checks++;
        if (top->div_busy || top->div_done || top->div_result != 0) {
          fail(g_div, "div", "not idle after abort at " + std::to_string(t) + ", " + tag);
        }
        return;
      }
      bench.tick();
    }
    g_div.checks++;
    if (top->div_busy || top->div_done || top->div_result != 0) {
      fail(g_div, "div", "not idle after done, " + tag);
    }
  };

  // corner pairs in every op and width
  for (int op = 0; op < 4; op++)
    for (int word = 0; word < 2; word++)
      for (uint64_t a : corners)
        for (uint64_t b : corners) run_one(op, word, a, b, -1, false);

  // random operands, back to back, with flushes, resets and gaps
  for (int i = 0; i < 20000; i++) {
    int op = rng() % 4;
    bool word = rng() % 3 == 0;
    uint64_t a = random_operand(rng, corners);
    uint64_t b = random_operand(rng, corners);
    int abort_at = -1;
    bool abort_reset = false;
    int pick = rng() % 20;
    if (pick == 0) abort_at = 0;
    if (pick >= 1 && pick <= 3) abort_at = 1 + rng() % (word ? latency_word : latency_double);
    if (pick == 4) {
      abort_at = 1 + rng() % (word ? latency_word : latency_double);
      abort_reset = true;
    }
    run_one(op, word, a, b, abort_at, abort_reset);
    int gap = rng() % 4 == 0 ? rng() % 3 : 0;
    for (int g = 0; g < gap; g++) bench.tick();
  }
}

// pmp
struct PmpCase {
  ref::PmpConfig config;
  uint64_t addr;
  int size;
  bool r, w, x;
  int priv;
};

bool dut_pmp(Bench& bench, const PmpCase& c) {
  auto* top = bench.top.get();
  uint64_t cfg = 0;
  for (int i = 0; i < 8; i++) cfg |= (uint64_t)c.config.cfg[i] << (8 * i);
  top->pmp_cfg = cfg;
  for (int word = 0; word < 14; word++) top->pmp_addr[word] = 0;
  for (int i = 0; i < 8; i++) {
    for (int bit = 0; bit < 54; bit++) {
      if ((c.config.addr[i] >> bit) & 1) {
        int pos = 54 * i + bit;
        top->pmp_addr[pos / 32] |= 1u << (pos % 32);
      }
    }
  }
  top->chk_addr = c.addr;
  top->chk_size = c.size;
  top->chk_read = c.r;
  top->chk_write = c.w;
  top->chk_exec = c.x;
  top->chk_priv = c.priv;
  top->eval();
  return top->chk_fault;
}

std::string describe(const PmpCase& c) {
  std::string s = "addr " + hex(c.addr) + " size " + std::to_string(c.size) + " rwx " +
                  std::to_string(c.r) + std::to_string(c.w) + std::to_string(c.x) + " priv " +
                  std::to_string(c.priv) + " |";
  for (int i = 0; i < 8; i++) {
    char buf[48];
    std::snprintf(buf, sizeof buf, " %02x:%llx", c.config.cfg[i],
                  (unsigned long long)c.config.addr[i]);
    s += buf;
  }
  return s;
}

// random cases reaching each outcome, by address mode of the deciding entry
long g_pmp_cover[ref::PMP_OUTCOMES][4];

void check_pmp(Bench& bench, const PmpCase& c, int expected) {
  int mode = 0;
  ref::PmpOutcome outcome = ref::pmp_decide(c.config, c.addr, c.size, c.r, c.w, c.x, c.priv, mode);
  bool model = ref::pmp_fault(outcome, c.priv);
  bool dut = dut_pmp(bench, c);
  if (expected < 0) g_pmp_cover[outcome][mode]++;
  g_pmp.checks++;
  if (expected >= 0 && model != (bool)expected) {
    fail(g_pmp, "pmp", "reference disagrees with directed case: " + describe(c));
  }
  if (dut != model) {
    fail(g_pmp, "pmp", "expected fault " + std::to_string(model) + ": " + describe(c));
  }
}

void run_pmp(Bench& bench, std::mt19937_64& rng) {
  const uint8_t R = 1, W = 2, X = 4, TOR = 1 << 3, NA4 = 2 << 3, NAPOT = 3 << 3, L = 0x80;
  const int M = 3, U = 0;
  auto blank = []() {
    PmpCase c;
    std::memset(&c, 0, sizeof c);
    c.size = 2;
    c.r = true;
    return c;
  };

  // no entries: machine passes, user faults
  PmpCase c = blank();
  c.addr = 0x80000000;
  c.priv = M;
  check_pmp(bench, c, 0);
  c.priv = U;
  check_pmp(bench, c, 1);
  c.r = false;
  check_pmp(bench, c, 0);

  // tor from zero, entry 0
  c = blank();
  c.config.cfg[0] = TOR | R | W | X;
  c.config.addr[0] = 0x1000 >> 2;
  c.priv = U;
  c.addr = 0xffc;
  check_pmp(bench, c, 0);
  c.addr = 0xff8;
  c.size = 3;
  check_pmp(bench, c, 0);
  c.addr = 0x1000;
  check_pmp(bench, c, 1);

  // tor ending inside a doubleword: partial match faults in both modes
  c = blank();
  c.config.cfg[0] = TOR | R | W | X;
  c.config.addr[0] = 0x1004 >> 2;
  c.addr = 0x1000;
  c.size = 3;
  c.priv = U;
  check_pmp(bench, c, 1);
  c.priv = M;
  check_pmp(bench, c, 1);
  c.size = 2;
  check_pmp(bench, c, 0);

  // tor with an empty range and with entry 1 above entry 0
  c = blank();
  c.config.cfg[0] = 0;
  c.config.addr[0] = 0x2000 >> 2;
  c.config.cfg[1] = TOR | R;
  c.config.addr[1] = 0x3000 >> 2;
  c.priv = U;
  c.addr = 0x1ffc;
  check_pmp(bench, c, 1);
  c.addr = 0x2000;
  check_pmp(bench, c, 0);
  c.addr = 0x2ffc;
  check_pmp(bench, c, 0);
  c.r = false;
  c.w = true;
  check_pmp(bench, c, 1);
  c.config.addr[1] = 0x1000 >> 2;
  c.w = false;
  c.r = true;
  c.addr = 0x1800;
  check_pmp(bench, c, 1);

  // na4 against a doubleword
  c = blank();
  c.config.cfg[0] = NA4 | R | W;
  c.config.addr[0] = 0x4004 >> 2;
  c.priv = U;
  c.addr = 0x4004;
  check_pmp(bench, c, 0);
  c.addr = 0x4000;
  check_pmp(bench, c, 1);
  c.size = 3;
  check_pmp(bench, c, 1);
  c.priv = M;
  check_pmp(bench, c, 1);

  // napot 8 bytes and 4 KiB
  c = blank();
  c.config.cfg[0] = NAPOT | X;
  c.config.addr[0] = 0x8000 >> 2;
  c.config.cfg[1] = NAPOT | R | W;
  c.config.addr[1] = (0x10000 >> 2) | 0x1ff;
  c.priv = U;
  c.x = true;
  c.r = false;
  c.addr = 0x8004;
  check_pmp(bench, c, 0);
  c.addr = 0x8000;
  c.size = 3;
  check_pmp(bench, c, 0);
  c.addr = 0x8008;
  check_pmp(bench, c, 1);
  c.x = false;
  c.w = true;
  c.addr = 0x10ff8;
  check_pmp(bench, c, 0);
  c.addr = 0x11000;
  check_pmp(bench, c, 1);

  // locked entries bind machine mode, unlocked ones do not
  c = blank();
  c.config.cfg[0] = NAPOT | R;
  c.config.addr[0] = (0x20000 >> 2) | 0x3ff;
  c.priv = M;
  c.r = false;
  c.w = true;
  c.addr = 0x20010;
  check_pmp(bench, c, 0);
  c.config.cfg[0] |= L;
  check_pmp(bench, c, 1);
  c.w = false;
  c.r = true;
  check_pmp(bench, c, 0);

  // lowest entry wins over a later permissive one
  c = blank();
  c.config.cfg[0] = NAPOT | L;
  c.config.addr[0] = (0x30000 >> 2) | 0x7;
  c.config.cfg[1] = NAPOT | R | W | X | L;
  c.config.addr[1] = (0x30000 >> 2) | 0x3ff;
  c.priv = M;
  c.addr = 0x30008;
  check_pmp(bench, c, 1);
  c.addr = 0x30040;
  check_pmp(bench, c, 0);

  // whole-space napot, and addresses beyond 56 bits
  c = blank();
  c.config.cfg[0] = NAPOT | R | W | X;
  c.config.addr[0] = (1ull << 54) - 1;
  c.priv = U;
  c.addr = 0x00fffffffffffff8ull;
  c.size = 3;
  check_pmp(bench, c, 0);
  c.addr = 0x0100000000000000ull;
  check_pmp(bench, c, 1);
  c.priv = M;
  check_pmp(bench, c, 0);
  c.config.cfg[0] |= L;
  check_pmp(bench, c, 0);
  c.addr = 0x8000000000000000ull;
  c.priv = U;
  check_pmp(bench, c, 1);

  // random configurations around a window
  const uint64_t word_limit = (1ull << 54) - 1;
  for (int i = 0; i < 300000; i++) {
    PmpCase r;
    std::memset(&r, 0, sizeof r);
    uint64_t window;
    switch (rng() % 4) {
      case 0:
        window = 0;
        break;
      case 1:
        window = word_limit - 2048;
        break;
      default:
        window = rng() & word_limit & ~0xfffull;
        break;
    }
    for (int e = 0; e < 8; e++) {
      r.config.cfg[e] = rng() & 0xff;
      if (rng() % 2) {
        r.config.addr[e] = window + rng() % 1024;
      } else {
        int ones = rng() % 12;
        if (rng() % 40 == 0) ones = 20 + rng() % 35;
        uint64_t base = (window + rng() % 1024) & word_limit;
        uint64_t low = ones >= 63 ? ~0ull : ((1ull << (ones + 1)) - 1);
        r.config.addr[e] = ((base & ~low) | (low >> 1)) & word_limit;
      }
    }
    r.size = rng() % 4;
    uint64_t word = window + rng() % 1100;
    if (rng() % 3 == 0) word = r.config.addr[rng() % 8] + (rng() % 5) - 2;
    uint64_t byte = ((word & word_limit) << 2) + (rng() % 4);
    if (rng() % 30 == 0) byte |= (rng() % 255 + 1ull) << 56;
    r.addr = byte & ~((1ull << r.size) - 1);
    int kind = rng() % 8;
    r.r = kind & 1;
    r.w = (kind >> 1) & 1;
    r.x = (kind >> 2) & 1;
    r.priv = rng() % 2 ? M : U;
    check_pmp(bench, r, -1);
  }

  // every mode must decide every outcome it can produce
  const char* outcome_names[] = {"no access", "no match", "partial", "machine open", "allowed",
                                 "denied"};
  const char* mode_names[] = {"-", "tor", "na4", "napot"};
  for (int o = ref::PMP_PARTIAL; o < ref::PMP_OUTCOMES; o++) {
    std::printf("pmp cover %-12s", outcome_names[o]);
    for (int m = 1; m < 4; m++) {
      std::printf(" %s %6ld", mode_names[m], g_pmp_cover[o][m]);
      bool reachable = !(o == ref::PMP_PARTIAL && m == 3);
      if (reachable && g_pmp_cover[o][m] < 100) {
        fail(g_pmp, "pmp", std::string("too few random cases: ") + outcome_names[o] + " " +
                               mode_names[m]);
      }
    }
    std::printf("\n");
  }
  std::printf("pmp cover no access %ld, no match %ld\n", g_pmp_cover[ref::PMP_NO_ACCESS][0],
              g_pmp_cover[ref::PMP_NO_MATCH][0]);
}

// rvc: every halfword, plus encodings checked by hand against the assembler
void run_rvc(Bench& bench) {
  auto* top = bench.top.get();
  long legal = 0;
  for (uint32_t h = 0; h < 0x10000; h++) {
    uint32_t expected = 0;
    bool ok = ref::rvc_expand((uint16_t)h, expected);
    top->rvc_insn_in = h;
    top->eval();
    g_rvc.checks++;
    if (top->rvc_illegal != !ok || (ok && top->rvc_insn_out != expected) ||
        (!ok && top->rvc_insn_out != 0)) {
      char buf[128];
      std::snprintf(buf, sizeof buf, "%04x expected illegal %d insn %08x got illegal %d insn %08x",
                    h, !ok, expected, top->rvc_illegal, top->rvc_insn_out);
      fail(g_rvc, "rvc", buf);
    }
    legal += ok;
  }

  struct Known {
    uint16_t half;
    uint32_t full;
  };
  const Known known[] = {
      {0x0001, 0x00000013},  // c.nop
      {0x1141, 0xff010113},  // c.addi sp, -16
      {0xe406, 0x00113423},  // c.sdsp ra, 8(sp)
      {0x60a2, 0x00813083},  // c.ldsp ra, 8(sp)
      {0x8082, 0x00008067},  // c.jr ra
      {0x9002, 0x00100073},  // c.ebreak
      {0x4505, 0x00100513},  // c.li a0, 1
      {0x852e, 0x00b00533},  // c.mv a0, a1
  };
  for (const Known& k : known) {
    uint32_t model = 0;
    g_rvc.checks++;
    if (!ref::rvc_expand(k.half, model) || model != k.full) {
      fail(g_rvc, "rvc", "reference expander wrong for known halfword " + hex(k.half));
    }
  }
  std::printf("rvc: %ld legal halfwords of 65536\n", legal);
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  std::mt19937_64 rng(seed);
  Bench bench(ctx.get());

  run_mul(bench, rng);
  run_div(bench, rng);
  run_pmp(bench, rng);
  run_rvc(bench);

  struct Row {
    const char* name;
    const Stats* stats;
  };
  const Row rows[] = {{"mul", &g_mul}, {"div", &g_div}, {"pmp", &g_pmp}, {"rvc", &g_rvc}};
  long failures = 0;
  std::printf("seed %llu, %ld cycles\n", (unsigned long long)seed, bench.cycle);
  for (const Row& r : rows) {
    std::printf("%-4s %9ld checks %6ld failures\n", r.name, r.stats->checks, r.stats->failures);
    failures += r.stats->failures;
  }
  std::printf(failures ? "FAILED\n" : "PASSED\n");
  return failures ? 1 : 0;
}
