#include "cw_test.h"

#define CSR_COUNT 19
#define FIRST_DSCRATCH 0x0D5C0000F1257001ull
#define SECOND_DSCRATCH 0x0D5C0000B0C0D002ull
#define DCSR_EBREAKM (1u << 15)

volatile uint64_t gpr_seen[32];
volatile uint64_t csr_first[CSR_COUNT];
volatile uint64_t csr_seen[CSR_COUNT];
volatile uint64_t csr_second[CSR_COUNT];
volatile uint64_t debug_seen[2];
volatile uint64_t debug_entries;
uint64_t saved_regs[16];

void rb_restore_body(void);

uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval) {
  (void)frame;
  (void)mepc;
  (void)mtval;
  cw_exit(0x200 | (mcause & 0xFF));
}

static uint64_t first_gpr(uint64_t k) { return k == 31 ? 0x50001008u : (0xA5ull << 56) | (k << 40) | (k * 0x10203); }

// Every GPR and every CSR of the state tap gets a first value, a device store forces the rollback
// target, then the program records what it finds, gives everything a second value and is flipped.
// After the rollback the recording runs again and must find the first values, which only the restore
// can have put back. The debug CSRs are set in debug mode, entered by a request and by ebreak.
__asm__(
    "  .text\n"
    "  .option push\n"
    "  .option norvc\n"
    "  .option norelax\n"

    // read in this order: mstatus, mtvec, mepc, mcause, mtval, mscratch, mie, mcounteren,
    // mcountinhibit, pmpcfg0, pmpaddr0 to pmpaddr7, minstret
    "  .macro read_csrs base\n"
    "  la t0, \\base\n"
    "  .irp csr, mstatus, mtvec, mepc, mcause, mtval, mscratch, mie, mcounteren, mcountinhibit, pmpcfg0\n"
    "  csrr t1, \\csr\n"
    "  sd t1, 0(t0)\n"
    "  addi t0, t0, 8\n"
    "  .endr\n"
    "  .irp csr, pmpaddr0, pmpaddr1, pmpaddr2, pmpaddr3, pmpaddr4, pmpaddr5, pmpaddr6, pmpaddr7, minstret\n"
    "  csrr t1, \\csr\n"
    "  sd t1, 0(t0)\n"
    "  addi t0, t0, 8\n"
    "  .endr\n"
    "  .endm\n"

    "  .globl rb_restore_body\n"
    "rb_restore_body:\n"
    "  la t0, saved_regs\n"
    "  sd ra, 0(t0)\n"
    "  sd sp, 8(t0)\n"
    "  sd gp, 16(t0)\n"
    "  sd tp, 24(t0)\n"
    "  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11\n"
    "  sd s\\k, 32 + 8 * \\k(t0)\n"
    "  .endr\n"

    // debug request from the program's own line, taken in this loop, which keeps clear of the
    // registers that the debug handler uses
    "  li t0, 0x40000028\n"
    "  li t1, 1\n"
    "  sw t1, 0(t0)\n"
    "1:\n"
    "  la a1, debug_entries\n"
    "  ld a2, 0(a1)\n"
    "  beqz a2, 1b\n"

    // first values, mtvec keeps the trap vector
    "  li t1, 0x221880\n"
    "  csrs mstatus, t1\n"
    "  li t1, 0x00000000800011F4\n"
    "  csrw mepc, t1\n"
    "  li t1, 0x8000000000000007\n"
    "  csrw mcause, t1\n"
    "  li t1, 0x7A1000000000BEEF\n"
    "  csrw mtval, t1\n"
    "  li t1, 0x5C5C00001111AAAA\n"
    "  csrw mscratch, t1\n"
    "  li t1, 0x808\n"
    "  csrw mie, t1\n"
    "  li t1, 5\n"
    "  csrw mcounteren, t1\n"
    "  li t1, 5\n"
    "  csrw mcountinhibit, t1\n"
    "  .irp k, 0, 1, 2, 3, 4, 5, 6, 7\n"
    "  li t1, 0x0000000020001000 + 0x111 * \\k\n"
    "  csrw pmpaddr\\k, t1\n"
    "  .endr\n"
    "  li t1, 0x111B0D1909171F0F\n"
    "  csrw pmpcfg0, t1\n"
    "  li t1, 0x0000123400005678\n"
    "  csrw minstret, t1\n"
    "  read_csrs csr_first\n"

    "  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, "
    "28, 29, 30\n"
    "  li x\\k, (0xA5 << 56) | (\\k << 40) | (\\k * 0x10203)\n"
    "  .endr\n"
    "  li x31, 0x50001008\n"
    "  .globl rb_restore_target\n"
    "rb_restore_target:\n"
    "  sd x30, 0(x31)\n"

    // the rollback resumes here
    "  la x31, gpr_seen\n"
    "  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, "
    "28, 29, 30\n"
    "  sd x\\k, 8 * \\k(x31)\n"
    "  .endr\n"
    "  read_csrs csr_seen\n"
    "  ebreak\n"

    // second values
    "  li t1, 0x221880\n"
    "  csrc mstatus, t1\n"
    "  csrr t1, mtvec\n"
    "  ori t1, t1, 1\n"
    "  csrw mtvec, t1\n"
    "  li t1, 0x0000000080002A08\n"
    "  csrw mepc, t1\n"
    "  li t1, 5\n"
    "  csrw mcause, t1\n"
    "  li t1, 0x00000000DEAD0002\n"
    "  csrw mtval, t1\n"
    "  li t1, 0x0000A5A5C3C30002\n"
    "  csrw mscratch, t1\n"
    "  li t1, 0x80\n"
    "  csrw mie, t1\n"
    "  li t1, 2\n"
    "  csrw mcounteren, t1\n"
    "  li t1, 4\n"
    "  csrw mcountinhibit, t1\n"
    "  .irp k, 0, 1, 2, 3, 4, 5, 6, 7\n"
    "  li t1, 0x0000000031000000 + 0x2222 * \\k\n"
    "  csrw pmpaddr\\k, t1\n"
    "  .endr\n"
    "  li t1, 0x0D0F19091B17110F\n"
    "  csrw pmpcfg0, t1\n"
    "  li t1, 0x0000000000777000\n"
    "  csrw minstret, t1\n"
    "  read_csrs csr_second\n"
    "  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, "
    "28, 29, 30, 31\n"
    "  li x\\k, ~((0xA5 << 56) | (\\k << 40) | (\\k * 0x10203))\n"
    "  .endr\n"
    "  .globl rb_flip_point\n"
    "rb_flip_point:\n"
    "  nop\n"

    // register work after the flip, so that the alarm comes inside this interval
    "  li t0, 120\n"
    "2:\n"
    "  add t1, t1, t2\n"
    "  xor t2, t2, t0\n"
    "  addi t0, t0, -1\n"
    "  bnez t0, 2b\n"

    "  la t0, saved_regs\n"
    "  ld ra, 0(t0)\n"
    "  ld sp, 8(t0)\n"
    "  ld gp, 16(t0)\n"
    "  ld tp, 24(t0)\n"
    "  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11\n"
    "  ld s\\k, 32 + 8 * \\k(t0)\n"
    "  .endr\n"
    "  ret\n"

    // a halt request gives dscratch0 and dcsr.ebreakm their first values, an ebreak records what
    // the restore gave back and sets the second values
    "  .align 2\n"
    "  .globl rb_debug_handler\n"
    "rb_debug_handler:\n"
    "  csrr t1, dcsr\n"
    "  srli t2, t1, 6\n"
    "  andi t2, t2, 7\n"
    "  li t0, 3\n"
    "  bne t2, t0, 3f\n"
    "  li t0, 0x40000028\n"
    "  sw zero, 0(t0)\n"
    "  li t0, 0x0D5C0000F1257001\n"
    "  csrw dscratch0, t0\n"
    "  li t0, 0x8000\n"
    "  csrs dcsr, t0\n"
    "  la t0, debug_entries\n"
    "  li t2, 1\n"
    "  sd t2, 0(t0)\n"
    "  dret\n"
    "3:\n"
    "  la t0, debug_seen\n"
    "  csrr t2, dscratch0\n"
    "  sd t2, 0(t0)\n"
    "  sd t1, 8(t0)\n"
    "  li t2, 0x0D5C0000B0C0D002\n"
    "  csrw dscratch0, t2\n"
    "  li t2, 0x8000\n"
    "  csrc dcsr, t2\n"
    "  csrr t2, dpc\n"
    "  addi t2, t2, 4\n"
    "  csrw dpc, t2\n"
    "  dret\n"
    "  .option pop\n");

int main(void) {
  rb_restore_body();
  for (uint64_t k = 1; k <= 30; k++) CHECK(gpr_seen[k] == first_gpr(k), 0x10 + k);
  for (int i = 0; i < CSR_COUNT; i++) CHECK(csr_seen[i] == csr_first[i], 0x40 + i);
  CHECK(debug_seen[0] == FIRST_DSCRATCH, 0x80);
  CHECK((debug_seen[1] & DCSR_EBREAKM) && ((debug_seen[1] >> 6) & 7) == 1, 0x81);

  // the second values are still in place at the end
  uint64_t now[CSR_COUNT] = {
      CSR_READ(mstatus),  CSR_READ(mtvec),    CSR_READ(mepc),     CSR_READ(mcause),   CSR_READ(mtval),
      CSR_READ(mscratch), CSR_READ(mie),      CSR_READ(mcounteren), CSR_READ(mcountinhibit), CSR_READ(pmpcfg0),
      CSR_READ(pmpaddr0), CSR_READ(pmpaddr1), CSR_READ(pmpaddr2), CSR_READ(pmpaddr3), CSR_READ(pmpaddr4),
      CSR_READ(pmpaddr5), CSR_READ(pmpaddr6), CSR_READ(pmpaddr7)};
  for (int i = 0; i < CSR_COUNT - 1; i++) CHECK(now[i] == csr_second[i], 0x60 + i);
  CHECK(CSR_READ(minstret) == csr_second[CSR_COUNT - 1], 0x60 + CSR_COUNT - 1);
  CHECK(csr_second[1] & 1, 0x7F);

  CSR_WRITE(mcountinhibit, 0);
  CSR_CLEAR(mtvec, 1);
  CSR_WRITE(pmpcfg0, 0);
  return 0;
}
