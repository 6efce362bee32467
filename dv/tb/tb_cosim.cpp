#include <cstring>
#include <memory>
#include <sstream>

#include "riscv/cfg.h"
#include "riscv/mmu.h"
#include "riscv/processor.h"
#include "riscv/simif.h"
#include "tb.h"

namespace {

constexpr uint64_t kInterruptBit = 1ull << 63;

// spike memory: the hart's TCMs as memory, every other address answered from the testbench's own device log
class IslandMemory : public simif_t {
 public:
  IslandMemory(const std::vector<AxiAccess> &axi, const CosimHart &hart)
      : axi_(axi), hart_(hart), itcm_(hart.tcm_bytes), dtcm_(hart.tcm_bytes) {
    config_.isa = "rv64imac_zicsr_zifencei_zicntr";
    config_.priv = "MU";
    config_.pmpregions = 8;
    config_.hartids = {hart.id};
  }

  char *addr_to_mem(reg_t addr) override {
    if (addr >= hart_.itcm_base && addr < hart_.itcm_base + hart_.tcm_bytes) return &itcm_[addr - hart_.itcm_base];
    if (addr >= hart_.dtcm_base && addr < hart_.dtcm_base + hart_.tcm_bytes) return &dtcm_[addr - hart_.dtcm_base];
    return nullptr;
  }

  bool reservable(reg_t addr) override {
    return addr >= hart_.dtcm_base && addr < hart_.dtcm_base + hart_.tcm_bytes;
  }
  bool mmio_fetch(reg_t, size_t, uint8_t *) override { return false; }

  // the other hart's half of a tcm faults and never reaches the bus
  static bool in_tcm_space(reg_t addr) { return addr >= kItcmBase && addr < kDtcmBase + kTcmBytes; }

  bool mmio_load(reg_t addr, size_t length, uint8_t *bytes) override {
    if (addr >> 32 || in_tcm_space(addr)) return false;
    if ((addr & ~0xFFFull) == kRegsBase) {
      for (size_t i = 0; i < length; i++) bytes[i] = uint8_t(register_value >> (8 * i));
      return register_ok;
    }
    const AxiAccess *access = next(false, addr, length, 0);
    if (!access) return false;
    for (size_t i = 0; i < length; i++) bytes[i] = uint8_t(access->data >> (8 * i));
    return access->resp == 0;
  }

  bool mmio_store(reg_t addr, size_t length, const uint8_t *bytes) override {
    if (addr >> 32 || in_tcm_space(addr)) return false;
    if ((addr & ~0xFFFull) == kRegsBase) return register_ok;
    uint64_t value = 0;
    for (size_t i = 0; i < length; i++) value |= uint64_t(bytes[i]) << (8 * i);
    const AxiAccess *access = next(true, addr, length, value);
    return access && access->resp == 0;
  }

  void proc_reset(unsigned) override {}
  const cfg_t &get_cfg() const override { return config_; }
  const std::map<size_t, processor_t *> &get_harts() const override { return harts_; }
  const char *get_symbol(uint64_t) override { return nullptr; }

  void load(uint64_t addr, const std::vector<uint8_t> &bytes) {
    for (size_t i = 0; i < bytes.size(); i++) {
      char *cell = addr_to_mem(addr + i);
      if (cell) *cell = char(bytes[i]);
    }
  }

  uint32_t instruction(uint64_t pc) {
    char *low = addr_to_mem(pc), *high = addr_to_mem(pc + 2);
    if (!low) return 0;
    uint32_t bits = uint8_t(low[0]) | uint32_t(uint8_t(low[1])) << 8;
    if ((bits & 3) == 3 && high) bits |= uint32_t(uint8_t(high[0])) << 16 | uint32_t(uint8_t(high[1])) << 24;
    return bits;
  }

  std::map<size_t, processor_t *> harts_;
  std::string error;
  size_t used = 0;
  bool register_ok = true;
  uint64_t register_value = 0;

 private:
  const AxiAccess *next(bool write, uint64_t addr, size_t length, uint64_t value) {
    // an access the core faults itself (an atomic to device space) never reaches AXI
    bool match = used < axi_.size() && axi_[used].write == write && axi_[used].addr == addr;
    if (!match && !register_ok) return nullptr;
    if (used >= axi_.size()) {
      if (error.empty()) error = "spike made a device access to 0x" + hex(addr) + " that never reached AXI";
      return nullptr;
    }
    const AxiAccess &access = axi_[used++];
    if (access.write != write || access.addr != addr || size_t(1) << access.size != length ||
        (write && access.data != value)) {
      if (error.empty())
        error = std::string("spike ") + (write ? "write" : "read") + " 0x" + hex(addr) + " differs from AXI access " +
                std::to_string(used - 1) + " to 0x" + hex(access.addr);
      return nullptr;
    }
    return &access;
  }

  static std::string hex(uint64_t value) {
    std::ostringstream text;
    text << std::hex << value;
    return text.str();
  }

  const std::vector<AxiAccess> &axi_;
  const CosimHart hart_;
  cfg_t config_;
  std::vector<char> itcm_, dtcm_;
};

std::string describe(const RetireEvent &event) {
  char text[160];
  snprintf(text, sizeof text, "step %lu pc 0x%lx insn 0x%08x rd x%d 0x%lx trap %d cause %d tval 0x%lx", event.step,
           event.pc, event.insn, event.rd, event.value, event.trap_kind, event.cause, event.tval);
  return text;
}

}  // namespace

std::string cosimulate(const ElfImage &elf, const std::vector<RetireEvent> &trace, const std::vector<AxiAccess> &axi,
                       uint64_t debug_addr, size_t &compared) {
  CosimHart lockstep;
  lockstep.debug_addr = debug_addr;
  return cosimulate(elf, trace, axi, lockstep, compared);
}

std::string cosimulate(const ElfImage &elf, const std::vector<RetireEvent> &trace, const std::vector<AxiAccess> &axi,
                       const CosimHart &target, size_t &compared) {
  IslandMemory memory(axi, target);
  for (const auto &segment : elf.segments) memory.load(segment.first, segment.second);
  std::ostringstream discard;
  std::unique_ptr<FILE, int (*)(FILE *)> log(fopen("/dev/null", "w"), fclose);
  FILE *sink = log.get();
  processor_t hart("rv64imac_zicsr_zifencei_zicntr", "MU", &memory.get_cfg(), &memory, target.id, false, sink,
                   discard);
  memory.harts_[target.id] = &hart;
  hart.reset();
  hart.enable_log_commits();
  state_t *state = hart.get_state();
  state->pc = target.boot;
  uint64_t debug_addr = target.debug_addr;

  compared = 0;
  for (const RetireEvent &event : trace) {
    std::string where = " at " + describe(event);
    if (state->pc != event.pc) {
      char text[64];
      snprintf(text, sizeof text, "spike is at pc 0x%lx", state->pc);
      return text + where;
    }
    hart.clear_waiting_for_interrupt();

    // debug entry as the island defines it, applied to spike directly
    if (event.trap_kind == 3) {
      state->dpc->write(event.pc);
      state->dcsr->update_fields(uint8_t(event.cause), 0, state->prv, false, elp_t::NO_LP_EXPECTED);
      state->debug_mode = true;
      hart.set_privilege(PRV_M, false);
      state->pc = debug_addr;
      compared++;
      continue;
    }

    // interrupts are taken where the island took them, spike checks that they were enabled
    if (event.trap_kind == 2) {
      reg_t bit = reg_t(1) << event.cause;
      state->mip->backdoor_write_with_mask(bit, bit);
      hart.step(1);
      state->mip->backdoor_write_with_mask(bit, 0);
      if (hart.get_csr(CSR_MCAUSE) != (kInterruptBit | event.cause) || hart.get_csr(CSR_MEPC) != event.pc)
        return "spike did not take the interrupt" + where;
      compared++;
      continue;
    }

    uint32_t insn = memory.instruction(event.pc);
    uint32_t rtl_insn = (event.insn & 3) == 3 ? event.insn : (event.insn & 0xFFFF);
    memory.register_ok = event.trap_kind == 0;
    memory.register_value = event.value;
    reg_t mepc_before = hart.get_csr(CSR_MEPC), mcause_before = hart.get_csr(CSR_MCAUSE);
    hart.step(1);
    if (!memory.error.empty()) return memory.error + where;

    reg_t vector = hart.get_csr(CSR_MTVEC) & ~reg_t(3);
    bool trapped = state->pc == vector && hart.get_csr(CSR_MEPC) == event.pc &&
                   (mepc_before != event.pc || mcause_before != hart.get_csr(CSR_MCAUSE) || event.trap_kind == 1);
    if (event.trap_kind == 1) {
      if (!trapped) return "spike retired the instruction" + where;
      if (hart.get_csr(CSR_MCAUSE) != reg_t(event.cause) || hart.get_csr(CSR_MTVAL) != event.tval) {
        char text[96];
        snprintf(text, sizeof text, "spike trap cause %lu tval 0x%lx", hart.get_csr(CSR_MCAUSE),
                 hart.get_csr(CSR_MTVAL));
        return text + where;
      }
      compared++;
      continue;
    }
    if (trapped) {
      char text[96];
      snprintf(text, sizeof text, "spike trapped with cause %lu tval 0x%lx", hart.get_csr(CSR_MCAUSE),
               hart.get_csr(CSR_MTVAL));
      return text + where;
    }
    if (insn != rtl_insn) {
      char text[64];
      snprintf(text, sizeof text, "spike instruction 0x%08x", insn);
      return text + where;
    }

    int spike_rd = 0;
    reg_t spike_value = 0;
    for (const auto &write : state->log_reg_write) {
      if ((write.first & 0xF) != 0 || (write.first >> 4) == 0) continue;
      spike_rd = int(write.first >> 4);
      spike_value = reg_t(write.second.v[0]);
    }
    if (spike_rd != event.rd || (!event.input_read && spike_value != event.value)) {
      char text[96];
      snprintf(text, sizeof text, "spike wrote x%d 0x%lx", spike_rd, spike_value);
      return text + where;
    }

    // input reads take the island's value
    if (event.input_read && event.rd) state->XPR.write(event.rd, event.value);
    compared++;
  }
  if (memory.used != axi.size()) {
    char text[96];
    snprintf(text, sizeof text, "%zu AXI accesses were not made by the retired stream", axi.size() - memory.used);
    return text;
  }
  return "";
}
