#include "cw_test.h"

#define AMO(op, addr, value) \
  ({ \
    uint64_t r_; \
    __asm__ volatile(#op " %0, %2, (%1)" : "=r"(r_) : "r"(addr), "r"(value) : "memory"); \
    r_; \
  })

volatile uint64_t cells[8] __attribute__((aligned(64)));
uint64_t sink;

int main(void) {
  uint64_t acc = 0;
  volatile uint64_t *d = cells;
  volatile uint32_t *w = (volatile uint32_t *)&cells[4];
  static const uint64_t values[] = {5, ~0ull, 0x8000000000000000ull, 0x7FFFFFFF, 0x80000000ull, 0};

  for (unsigned i = 0; i < sizeof values / sizeof values[0]; i++) {
    uint64_t v = values[i];
    d[0] = 0x0F0F0F0F0F0F0F0Full + i;
    w[0] = 0x80000001u + i;
    acc += AMO(amoswap.d, d, v);
    acc += AMO(amoadd.d, d, v);
    acc += AMO(amoxor.d, d, v);
    acc += AMO(amoand.d, d, v);
    acc += AMO(amoor.d, d, v);
    acc += AMO(amomin.d, d, v);
    acc += AMO(amomax.d, d, v);
    acc += AMO(amominu.d, d, v);
    acc += AMO(amomaxu.d, d, v);
    acc += AMO(amoswap.w, w, v);
    acc += AMO(amoadd.w, w, v);
    acc += AMO(amoxor.w, w, v);
    acc += AMO(amoand.w, w, v);
    acc += AMO(amoor.w, w, v);
    acc += AMO(amomin.w, w, v);
    acc += AMO(amomax.w, w, v);
    acc += AMO(amominu.w, w, v);
    acc += AMO(amomaxu.w, w, v);
    acc += AMO(amoadd.d.aqrl, d, v);
    acc += AMO(amoor.w.aq, w + 1, v);
    acc += AMO(amoand.w.rl, w + 1, v);
    acc += d[0] + w[0] + w[1];
  }

  // load-reserved and store-conditional
  uint64_t fail_flag, old;
  d[1] = 100;
  __asm__ volatile("lr.d %0, (%2)\n\taddi %0, %0, 1\n\tsc.d %1, %0, (%2)" : "=&r"(old), "=&r"(fail_flag)
                   : "r"(&d[1]) : "memory");
  CHECK(fail_flag == 0 && d[1] == 101, 1);
  __asm__ volatile("sc.d %0, %1, (%2)" : "=&r"(fail_flag) : "r"(7ull), "r"(&d[1]) : "memory");
  CHECK(fail_flag != 0 && d[1] == 101, 2);
  __asm__ volatile("lr.w.aq %0, (%2)\n\tsc.w.rl %1, %0, (%3)" : "=&r"(old), "=&r"(fail_flag)
                   : "r"(&d[2]), "r"(&d[3]) : "memory");
  CHECK(fail_flag != 0, 3);
  w[2] = 0xFFFFFFF0u;
  __asm__ volatile("lr.w %0, (%2)\n\taddi %0, %0, -1\n\tsc.w %1, %0, (%2)" : "=&r"(old), "=&r"(fail_flag)
                   : "r"(&w[2]) : "memory");
  CHECK(fail_flag == 0 && w[2] == 0xFFFFFFEFu, 4);

  // counter loop as software would write it
  d[5] = 0;
  for (int k = 0; k < 50; k++) {
    uint64_t seen, status;
    do {
      __asm__ volatile("lr.d %0, (%2)\n\taddi %0, %0, 3\n\tsc.d %1, %0, (%2)" : "=&r"(seen), "=&r"(status)
                       : "r"(&d[5]) : "memory");
    } while (status);
  }
  CHECK(d[5] == 150, 5);
  sink = acc;
  return 0;
}
