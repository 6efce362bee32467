#include "cw_test.h"

#define CSR_SWAP(name, v) ({ uint64_t r_; __asm__ volatile("csrrw %0, " #name ", %1" : "=r"(r_) : "r"(v)); r_; })
#define CSR_SETS(name, v) ({ uint64_t r_; __asm__ volatile("csrrs %0, " #name ", %1" : "=r"(r_) : "r"(v)); r_; })
#define CSR_CLEARS(name, v) ({ uint64_t r_; __asm__ volatile("csrrc %0, " #name ", %1" : "=r"(r_) : "r"(v)); r_; })

volatile uint64_t trap_cause, trap_value, trap_count;

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  trap_cause = mcause;
  trap_value = mtval;
  trap_count++;
  uint16_t low = *(volatile uint16_t *)(uintptr_t)mepc;
  return mepc + ((low & 3) == 3 ? 4 : 2);
}

uint64_t log_values[64];

int main(void) {
  unsigned n = 0;

  // read-write, set and clear forms on a plain register
  CSR_WRITE(mscratch, 0x0123456789ABCDEFull);
  log_values[n++] = CSR_SWAP(mscratch, 0xFFFF0000FFFF0000ull);
  log_values[n++] = CSR_SETS(mscratch, 0x00000000000000FFull);
  log_values[n++] = CSR_CLEARS(mscratch, 0xF0F0F0F0F0F0F0F0ull);
  log_values[n++] = CSR_READ(mscratch);
  __asm__ volatile("csrrwi %0, mscratch, 21" : "=r"(log_values[n++]));
  __asm__ volatile("csrrsi %0, mscratch, 10" : "=r"(log_values[n++]));
  __asm__ volatile("csrrci %0, mscratch, 1" : "=r"(log_values[n++]));
  __asm__ volatile("csrrs %0, mscratch, x0" : "=r"(log_values[n++]));
  CHECK(CSR_READ(mscratch) == 30, 1);

  // trap registers are writable
  uint64_t vector = CSR_READ(mtvec);
  CSR_WRITE(mepc, 0x80001234ull);
  log_values[n++] = CSR_READ(mepc);
  CSR_WRITE(mepc, 0x80001237ull);
  log_values[n++] = CSR_READ(mepc);
  CSR_WRITE(mcause, 0x800000000000000Bull);
  log_values[n++] = CSR_READ(mcause);
  CSR_WRITE(mcause, 5);
  log_values[n++] = CSR_READ(mcause);
  CSR_WRITE(mtval, 0xFEDCBA9876543210ull);
  log_values[n++] = CSR_READ(mtval);
  CSR_WRITE(mtvec, 0x80004000ull);
  log_values[n++] = CSR_READ(mtvec);
  CSR_WRITE(mtvec, vector);
  CHECK(CSR_READ(mtvec) == vector, 2);

  // write-any-read-legal fields
  log_values[n++] = CSR_READ(misa);
  log_values[n++] = CSR_READ(mhartid);
  CSR_WRITE(mie, ~0ull);
  log_values[n++] = CSR_READ(mie);
  CSR_WRITE(mie, 0);
  log_values[n++] = CSR_READ(mie);
  log_values[n++] = CSR_READ(mstatus);
  CSR_SET(mstatus, 1ull << 7);
  log_values[n++] = CSR_READ(mstatus);
  CSR_CLEAR(mstatus, 3ull << 11);
  log_values[n++] = CSR_READ(mstatus);
  CSR_SET(mstatus, 3ull << 11);
  log_values[n++] = CSR_READ(mstatus);
  CSR_SET(mstatus, 1ull << 21);
  log_values[n++] = CSR_READ(mstatus);
  CSR_CLEAR(mstatus, 1ull << 21);
  CSR_WRITE(mcounteren, ~0ull);
  log_values[n++] = CSR_READ(mcounteren);
  CSR_WRITE(mcounteren, 0);

  // pmp registers with every entry off
  CSR_WRITE(pmpaddr0, ~0ull);
  log_values[n++] = CSR_READ(pmpaddr0);
  CSR_WRITE(pmpaddr7, 0x0000123456789ABCull);
  log_values[n++] = CSR_READ(pmpaddr7);
  CSR_WRITE(pmpaddr0, 0);
  CSR_WRITE(pmpaddr7, 0);
  log_values[n++] = CSR_READ(pmpcfg0);

  // minstret after a write counts from the written value
  CSR_WRITE(minstret, 1000);
  __asm__ volatile("nop\n\tnop\n\tnop");
  log_values[n++] = CSR_READ(minstret);

  // illegal accesses trap with the instruction in mtval
  trap_count = 0;
  __asm__ volatile("csrr t0, 0x7C0" ::: "t0");
  CHECK(trap_count == 1 && trap_cause == 2, 3);
  log_values[n++] = trap_value;
  __asm__ volatile("csrw mhartid, zero");
  CHECK(trap_count == 2 && trap_cause == 2, 4);
  log_values[n++] = trap_value;
  __asm__ volatile("csrr t0, dcsr" ::: "t0");
  CHECK(trap_count == 3 && trap_cause == 2, 5);
  __asm__ volatile("csrr t0, dpc" ::: "t0");
  CHECK(trap_count == 4 && trap_cause == 2, 6);
  return 0;
}
