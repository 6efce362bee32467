#ifndef CW_TEST_H
#define CW_TEST_H

#include <stdint.h>

#define CW_ITCM_BASE 0x80000000u
#define CW_DTCM_BASE 0x80010000u
#define CW_REGS_BASE 0x80020000u

/* testbench device map */
#define TB_END_ADDR 0x40000000u
#define TB_CONSOLE_ADDR 0x40000008u
#define TB_MTIMECMP_ADDR 0x40000010u
#define TB_SOFT_LINE_ADDR 0x40000018u
#define TB_EXT_LINE_ADDR 0x40000020u
#define TB_DEBUG_LINE_ADDR 0x40000028u
#define TB_SENSOR_ADDR 0x50000000u
#define TB_SENSOR_COUNT_ADDR 0x50000008u
#define TB_ACTUATOR_BASE 0x50001000u
#define TB_SLOW_BASE 0x50002000u
#define TB_SLVERR_BASE 0x50003000u
#define TB_DECERR_BASE 0x50004000u
#define TB_RAM_BASE 0x60000000u
#define TB_RAM_BYTES 0x20000u

/* island registers */
#define CW_REG_CTRL 0x00Cu
#define CW_REG_STATUS 0x010u
#define CW_REG_WDG_KICK 0x03Cu
#define CW_REG_FAULT_STATUS 0x04Cu
#define CW_REG_CKPT_HOLD 0x070u
#define CW_REG_RUN_CYCLES 0x074u
#define CW_WDG_KICK_KEY 0x4B49434Bu

#define MMIO8(a) (*(volatile uint8_t *)(uintptr_t)(a))
#define MMIO16(a) (*(volatile uint16_t *)(uintptr_t)(a))
#define MMIO32(a) (*(volatile uint32_t *)(uintptr_t)(a))
#define MMIO64(a) (*(volatile uint64_t *)(uintptr_t)(a))

#define CSR_READ(name) ({ uint64_t v_; __asm__ volatile("csrr %0, " #name : "=r"(v_)); v_; })
#define CSR_WRITE(name, v) __asm__ volatile("csrw " #name ", %0" ::"r"((uint64_t)(v)))
#define CSR_SET(name, v) __asm__ volatile("csrs " #name ", %0" ::"r"((uint64_t)(v)))
#define CSR_CLEAR(name, v) __asm__ volatile("csrc " #name ", %0" ::"r"((uint64_t)(v)))

#define MCAUSE_INTERRUPT (1ull << 63)

/* saved registers, x0 slot unused, handed to cw_trap by the trap vector */
struct cw_frame {
  uint64_t x[32];
};

/* return value is the pc to resume at */
uint64_t cw_trap(struct cw_frame *frame, uint64_t mcause, uint64_t mepc, uint64_t mtval);

void cw_exit(uint64_t code) __attribute__((noreturn));

#define CHECK(cond, code) \
  do { \
    if (!(cond)) cw_exit(code); \
  } while (0)

#endif
