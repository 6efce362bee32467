#ifndef BUS_TIMER_H
#define BUS_TIMER_H

#include "split.h"

/* device of the bus timer tests, answered by the testbench in cycle a + BUS_TIMEOUT - 2 of each
   access's own valid */
#define BUS_TIMER_BASE 0x30000000u
#define BUS_TIMER_STRIDE 0x100u

/* contents before the run, the value each hart stores and the word it leaves at address + 8 */
#define BUS_TIMER_PATTERN(addr) (0x0123456789ABCDEFull ^ ((uint64_t)(addr) << 24) ^ (uint64_t)(addr))
#define BUS_TIMER_STORED(addr) (~BUS_TIMER_PATTERN(addr))
#define BUS_TIMER_RESULT(addr) ((addr) + 8u)
#define BUS_TIMER_FAULTED 0xFA17EDull

/* Both harts run the same code from the same offset in their own halves, with no branch and no
   multiply or divide before the first device access, so they present it in the same cycle. */
static inline uint32_t bus_timer_addr(void) { return BUS_TIMER_BASE + (uint32_t)split_hart() * BUS_TIMER_STRIDE; }

#endif
