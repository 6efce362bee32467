#include "cw_test.h"

static const uint64_t pattern[4] = {0x8899AABBCCDDEEFFull, 0x0011223344556677ull, 0xF0E1D2C3B4A59687ull,
                                    0x7F80017E02FD03FCull};

uint64_t dtcm_buffer[16];
uint64_t sink;

// every load and store width at every legal alignment of one region
static uint64_t sweep(volatile uint8_t *base) {
  uint64_t acc = 0;
  volatile uint64_t *d = (volatile uint64_t *)base;
  for (int i = 0; i < 4; i++) d[i] = pattern[i];

  for (int off = 0; off < 16; off++) acc = acc * 31 + ((volatile int8_t *)base)[off];
  for (int off = 0; off < 16; off++) acc = acc * 31 + base[off];
  for (int off = 0; off < 16; off += 2) acc = acc * 31 + *(volatile int16_t *)(base + off);
  for (int off = 0; off < 16; off += 2) acc = acc * 31 + *(volatile uint16_t *)(base + off);
  for (int off = 0; off < 16; off += 4) acc = acc * 31 + *(volatile int32_t *)(base + off);
  for (int off = 0; off < 16; off += 4) acc = acc * 31 + *(volatile uint32_t *)(base + off);
  for (int off = 0; off < 16; off += 8) acc = acc * 31 + *(volatile uint64_t *)(base + off);

  for (int off = 0; off < 8; off++) base[16 + off] = (uint8_t)(0xA0 + off);
  for (int off = 0; off < 8; off += 2) *(volatile uint16_t *)(base + 24 + off) = (uint16_t)(0xBEEF + off);
  *(volatile uint32_t *)(base + 32) = 0xCAFEF00Du;
  *(volatile uint32_t *)(base + 36) = 0x80000001u;
  *(volatile uint64_t *)(base + 40) = 0xDEADBEEF01234567ull;
  for (int off = 16; off < 48; off += 8) acc = acc * 31 + *(volatile uint64_t *)(base + off);

  // store then load of the same word, back to back
  for (int k = 0; k < 8; k++) {
    d[6] = acc + k;
    acc ^= d[6];
    base[49 + k] = (uint8_t)k;
    acc += *(volatile uint64_t *)(base + 48);
  }
  return acc;
}

int main(void) {
  uint64_t local = sweep((volatile uint8_t *)dtcm_buffer);
  uint64_t remote = sweep((volatile uint8_t *)(uintptr_t)(TB_RAM_BASE + 0x100));
  CHECK(local == remote, 1);

  // loads from the ITCM see the program image
  const volatile uint64_t *image = pattern;
  uint64_t itcm = 0;
  for (int i = 0; i < 4; i++) itcm += image[i];
  CHECK(itcm == pattern[0] + pattern[1] + pattern[2] + pattern[3], 2);

  CHECK(((volatile int8_t *)dtcm_buffer)[0] == -1, 3);
  CHECK(((volatile uint16_t *)dtcm_buffer)[1] == 0xCCDD, 4);
  CHECK(((volatile int32_t *)dtcm_buffer)[1] == (int32_t)0x8899AABB, 5);
  sink = local + itcm;
  return 0;
}
