#include <cstdio>

#include "Vcw_rst_sync.h"
#include "verilated.h"

namespace {

int failures = 0;

void expect(bool condition, const char *what, int cycle) {
  if (!condition) {
    std::printf("FAIL cycle %d: %s\n", cycle, what);
    failures++;
  }
}

struct Sample {
  int por_rst_n, quiesce, rst_n;
};

// drive the resets for the cycle, then the rising edge; returns the outputs after it
Sample edge(Vcw_rst_sync &top, int por_n, int rst_n) {
  top.por_n = por_n;
  top.rst_n = rst_n;
  top.clk = 0;
  top.eval();
  top.clk = 1;
  top.eval();
  return {top.por_rst_n, top.func_quiesce, top.func_rst_n};
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  VerilatedContext context;
  Vcw_rst_sync top(&context);

  // power-on reset asserts everything without a clock edge
  top.por_n = 1;
  top.rst_n = 1;
  top.clk = 0;
  top.eval();
  top.por_n = 0;
  top.rst_n = 1;
  top.clk = 0;
  top.eval();
  expect(!top.por_rst_n && top.func_quiesce && !top.func_rst_n, "por_n assertion not immediate", 0);
  for (int i = 0; i < 3; i++) edge(top, 0, 1);

  // por_n release: power-on domain after 2 edges, functional after 3
  Sample s1 = edge(top, 1, 1);
  Sample s2 = edge(top, 1, 1);
  Sample s3 = edge(top, 1, 1);
  expect(!s1.por_rst_n && s2.por_rst_n, "power-on release not at the second edge", 2);
  expect(!s2.rst_n && s3.rst_n, "functional release not at the third edge", 3);
  expect(s2.quiesce && !s3.quiesce, "quiesce not dropped with the functional release", 3);
  for (int i = 0; i < 5; i++) edge(top, 1, 1);

  // rst_n assertion: quiesce at the third edge, reset at the fourth
  Sample a[6];
  a[0] = edge(top, 1, 0);
  for (int i = 1; i < 6; i++) a[i] = edge(top, 1, 0);
  expect(!a[0].quiesce && !a[1].quiesce && a[2].quiesce, "quiesce not raised at the third edge", 10);
  expect(a[2].rst_n && !a[3].rst_n, "functional reset not asserted at the fourth edge", 11);
  expect(a[3].quiesce && a[5].quiesce && !a[5].rst_n, "quiesce or reset dropped while rst_n low", 13);
  for (int i = 0; i < 6; i++) expect(a[i].por_rst_n, "rst_n reached the power-on domain", 14);

  // rst_n release: functional release and quiesce drop at the third edge
  Sample r[4];
  for (int i = 0; i < 4; i++) r[i] = edge(top, 1, 1);
  expect(!r[1].rst_n && r[2].rst_n && !r[2].quiesce && r[1].quiesce, "rst_n release not at the third edge", 17);

  // a one-cycle rst_n pulse still gives quiesce then at least one reset cycle
  Sample p[6];
  p[0] = edge(top, 1, 0);
  for (int i = 1; i < 6; i++) p[i] = edge(top, 1, 1);
  bool quiesced = false, reset_seen = false, reset_before_quiesce = false;
  for (int i = 0; i < 6; i++) {
    if (!p[i].rst_n && !quiesced) reset_before_quiesce = true;
    if (p[i].quiesce) quiesced = true;
    if (!p[i].rst_n) reset_seen = true;
  }
  expect(reset_seen && !reset_before_quiesce && p[5].rst_n, "short rst_n pulse mishandled", 23);

  // por_n in the middle of a functional reset
  edge(top, 1, 0);
  edge(top, 1, 0);
  top.por_n = 0;
  top.clk = 0;
  top.eval();
  expect(!top.por_rst_n && !top.func_rst_n && top.func_quiesce, "por_n not immediate during rst_n", 26);

  std::printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
