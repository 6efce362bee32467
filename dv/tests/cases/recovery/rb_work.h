#ifndef RB_WORK_H
#define RB_WORK_H

#include <stdint.h>

/* register-only work of about four instructions per round, kept out of line so its length is fixed.
   The empty asm keeps the compiler from treating calls with equal arguments as one. */
__attribute__((noinline)) static uint64_t rb_work(uint64_t rounds) {
  uint64_t acc = 1;
  for (uint64_t k = 0; k < rounds; k++) {
    acc = acc * 5 + k;
    __asm__ volatile("" ::: "memory");
  }
  return acc;
}

/* a retirement the testbench can arm a flip or a pulse on */
#define RB_MARK(name) __asm__ volatile(".globl " #name "\n" #name ":\n  nop" ::: "memory")

#endif
