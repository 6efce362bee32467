#include "cw_test.h"

#define FILL_BLOCKS 20
#define FILL_BLOCK_WORDS 16
#define FILL_BASE 0x5A5A0000ull

static volatile uint64_t fill_table[FILL_BLOCKS * FILL_BLOCK_WORDS];

// back-to-back stores, one DTCM word each, so that every store takes its own undo entry and the
// store after the high-water mark is already in the pipeline when the checkpoint is requested
static void fill(volatile uint64_t *table) {
  __asm__ volatile(
      "mv t0, %0\n"
      "li t1, %1\n"
      ".rept 20\n"
      ".set offset, 0\n"
      ".rept 16\n"
      "sd t1, offset(t0)\n"
      ".set offset, offset + 8\n"
      ".endr\n"
      "addi t0, t0, 128\n"
      "addi t1, t1, 1\n"
      ".endr\n"
      :
      : "r"(table), "i"(FILL_BASE)
      : "t0", "t1", "memory");
}

int main(void) {
  // the device store forces a checkpoint just before the burst
  MMIO64(TB_ACTUATOR_BASE) = 1;
  fill(fill_table);
  MMIO64(TB_ACTUATOR_BASE + 8) = 2;

  for (int block = 0; block < FILL_BLOCKS; block++)
    for (int word = 0; word < FILL_BLOCK_WORDS; word++)
      CHECK(fill_table[block * FILL_BLOCK_WORDS + word] == FILL_BASE + (uint64_t)block, 1 + block);
  return 0;
}
