#pragma once

#include <map>
#include <memory>

#include "Vcw_bus_regs_tb.h"
#include "Vcw_bus_regs_tb___024root.h"
#include "bus_tb.h"
#include "regs_model.h"

// apb slave, register block, fault collection and watchdog against the register model
class RegsBench {
 public:
  static const uint32_t kRegsBase = 0x20000;

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcw_bus_regs_tb> dut;
  regs::Model model;
  regs::Cycle in;
  TestLog* log;
  std::mt19937 rng;
  uint64_t cycle = 0;

  // apb request of this cycle
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0, pstrb = 0xF;

  // core port requests, core 1 only in split mode
  bool core_valid = false, core_write = false;
  uint32_t core_addr = 0, core_wdata = 0;
  bool core_granted = false;
  regs::Result core_expected;
  bool core_rsp_expected = false;
  bool core1_valid = false, core1_write = false;
  uint32_t core1_addr = 0, core1_wdata = 0;
  bool core1_granted = false;
  regs::Result core1_expected;
  bool core1_rsp_expected = false;
  bool core1_first = false;

  // tcm window stand-in
  std::map<uint32_t, uint32_t> tcm;
  int win_latency = 2;
  int win_wait = -1;
  bool win_busy = false;
  bool win_err_next = false;
  uint32_t win_rdata = 0;
  int win_ready_percent = 70;
  int inject_seen = 0;
  int last_inject = 0;

  RegsBench(TestLog* test_log, uint32_t seed) : log(test_log), rng(seed) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->fatalOnError(false);
    dut.reset(new Vcw_bus_regs_tb(context.get()));
    dut->por_n = 1;
    dut->rst_n = 1;
    dut->clk = 0;
    dut->eval();
  }

  ~RegsBench() { dut->final(); }

  uint32_t rand(uint32_t n) { return n ? rng() % n : 0; }

  void compare_state() {
    log->check(dut->cfg_run == model.run, "cycle %lu cfg_run %d expected %d", cycle, dut->cfg_run,
               model.run);
    log->check(dut->cfg_split == model.split, "cycle %lu cfg_split", cycle);
    log->check(dut->cfg_triple == model.triple_active, "cycle %lu cfg_triple %d expected %d", cycle,
               dut->cfg_triple, model.triple_active);
    log->check(dut->cfg_boot_addr == model.boot, "cycle %lu cfg_boot_addr", cycle);
    log->check(dut->cfg_ckpt_interval == model.ckpt_interval, "cycle %lu cfg_ckpt_interval", cycle);
    log->check(dut->cfg_bus_timeout == model.bus_timeout, "cycle %lu cfg_bus_timeout", cycle);
    log->check(dut->cfg_ecc_inject == model.ecc_inject, "cycle %lu cfg_ecc_inject %d expected %d",
               cycle, dut->cfg_ecc_inject, model.ecc_inject);
    log->check(dut->fault_irq == model.irq, "cycle %lu fault_irq %d expected %d", cycle,
               dut->fault_irq, model.irq);
    log->check(dut->err_pin == model.err_pin, "cycle %lu err_pin %d expected %d", cycle,
               dut->err_pin, model.err_pin);
    log->check(dut->safe_state == (model.safe || model.wdg_safe),
               "cycle %lu safe_state %d expected %d", cycle, dut->safe_state,
               model.safe || model.wdg_safe);
    log->check(dut->wdg_safe == model.wdg_safe, "cycle %lu wdg_safe %d expected %d", cycle,
               dut->wdg_safe, model.wdg_safe);
  }

  void drive() {
    dut->rst_n = in.rst_n && dut->por_n;
    dut->apb_psel = psel;
    dut->apb_penable = penable;
    dut->apb_pwrite = pwrite;
    dut->apb_paddr = paddr;
    dut->apb_pwdata = pwdata;
    dut->apb_pstrb = pstrb;
    dut->apb_pprot = 0;
    dut->reg0_req_valid = core_valid;
    dut->reg0_req_addr = core_addr;
    dut->reg0_req_write = core_write;
    dut->reg0_req_wdata = core_wdata;
    dut->reg1_req_valid = core1_valid;
    dut->reg1_req_addr = core1_addr;
    dut->reg1_req_write = core1_write;
    dut->reg1_req_wdata = core1_wdata;
    dut->stat_init_done = in.init_done;
    dut->stat_ckpt_valid = in.ckpt_valid;
    dut->stat_ckpt_hold = in.ckpt_hold;
    dut->stat_recovery_valid = in.recovery_valid;
    dut->stat_recovery_cycles = in.recovery_cycles;
    dut->stat_forward = in.forward;
    dut->stat_forward_event = in.forward_event;
    dut->stat_forward_minority = in.forward_minority;
    dut->stat_fallback_event = in.fallback_event;
    dut->stat_forward_fallback = in.forward_fallback;
    dut->src_fault = in.src;
    dut->src_ecc_addr = in.ecc_addr;
    dut->src_bus_addr = in.bus_addr;
    // window: accept at random, answer after the latency
    dut->win_req_ready = !win_busy && int(rand(100)) < win_ready_percent;
    dut->win_rsp_valid = win_busy && win_wait == 0;
    dut->win_rsp_rdata = dut->win_rsp_valid ? win_rdata : 0;
    dut->win_rsp_err = dut->win_rsp_valid && win_err_next;
  }

  void tick() {
    drive();
    dut->clk = 0;
    dut->eval();
    bool powered = dut->por_n;
    if (!in.rst_n) model.functional_reset();
    if (powered) compare_state();

    // core response of the access granted last cycle
    if (powered && in.rst_n) {
      log->check(dut->reg0_rsp_valid == core_rsp_expected, "cycle %lu reg0_rsp_valid %d expected %d",
                 cycle, dut->reg0_rsp_valid, core_rsp_expected);
      if (core_rsp_expected && dut->reg0_rsp_valid) {
        log->check(dut->reg0_rsp_err == core_expected.err &&
                       (core_expected.err || dut->reg0_rsp_rdata == core_expected.rdata),
                   "cycle %lu core response %08x/%d expected %08x/%d", cycle, dut->reg0_rsp_rdata,
                   dut->reg0_rsp_err, core_expected.rdata, core_expected.err);
      }
    }

    if (powered && in.rst_n) {
      log->check(dut->reg1_rsp_valid == core1_rsp_expected,
                 "cycle %lu reg1_rsp_valid %d expected %d", cycle, dut->reg1_rsp_valid,
                 core1_rsp_expected);
      if (core1_rsp_expected && dut->reg1_rsp_valid) {
        log->check(dut->reg1_rsp_err == core1_expected.err &&
                       (core1_expected.err || dut->reg1_rsp_rdata == core1_expected.rdata),
                   "cycle %lu core 1 response %08x/%d expected %08x/%d", cycle,
                   dut->reg1_rsp_rdata, dut->reg1_rsp_err, core1_expected.rdata,
                   core1_expected.err);
      }
    }

    // apb first, then the cores in turn
    bool apb_reg = psel && !penable && (paddr & ~0xFFFu) == kRegsBase;
    bool both = core_valid && core1_valid && !apb_reg && in.rst_n;
    bool core_access = core_valid && !apb_reg && in.rst_n && !(both && core1_first);
    bool core1_access = core1_valid && !apb_reg && in.rst_n && !(both && !core1_first);
    if (both) core1_first = !core1_first;
    if (powered && in.rst_n) {
      log->check(dut->reg0_req_ready == core_access, "cycle %lu reg0_req_ready %d expected %d",
                 cycle, dut->reg0_req_ready, core_access);
      log->check(dut->reg1_req_ready == core1_access, "cycle %lu reg1_req_ready %d expected %d",
                 cycle, dut->reg1_req_ready, core1_access);
    }
    core_granted = core_access;
    core_rsp_expected = core_access;
    core1_granted = core1_access;
    core1_rsp_expected = core1_access;

    // window stand-in
    bool inject_taken = dut->win_req_valid && dut->win_req_ready && dut->win_req_write;
    if (dut->win_req_valid && dut->win_req_ready) {
      uint32_t key = (dut->win_req_tcm << 16) | (dut->win_req_addr << 2);
      if (dut->win_req_write) {
        uint32_t old = tcm.count(key) ? tcm[key] : 0;
        uint32_t mask = 0;
        for (int b = 0; b < 4; b++)
          if ((dut->win_req_strb >> b) & 1) mask |= 0xFFu << (8 * b);
        tcm[key] = (old & ~mask) | (dut->win_req_wdata & mask);
        last_inject = dut->win_req_inject;
        if (dut->win_req_inject) inject_seen++;
        win_rdata = 0;
      } else {
        win_rdata = tcm.count(key) ? tcm[key] : 0;
      }
      win_busy = true;
      win_wait = win_latency;
    } else if (win_busy) {
      if (win_wait == 0) {
        win_busy = false;
        win_wait = -1;
      } else {
        win_wait--;
      }
    }
    if (!in.rst_n) {
      win_busy = false;
      win_wait = -1;
    }

    if (powered) {
      uint32_t off = apb_reg ? (paddr & 0xFFF) : (core1_access ? core1_addr : core_addr);
      bool wr = apb_reg ? pwrite : (core1_access ? core1_write : core_write);
      uint32_t data = apb_reg ? pwdata : (core1_access ? core1_wdata : core_wdata);
      uint32_t strb = apb_reg ? pstrb : 0xF;
      regs::Result r = model.step(in, apb_reg || core_access || core1_access, wr, off, data, strb,
                                  inject_taken);
      if (apb_reg) apb_expected = r;
      if (core_access) core_expected = r;
      if (core1_access) core1_expected = r;
    } else {
      model.power_on();
    }

    dut->clk = 1;
    dut->eval();
    sva_check(context.get(), log, cycle);
    context->timeInc(1);
    cycle++;
    in.src = 0;
    in.ckpt_valid = false;
    in.recovery_valid = false;
    in.forward_event = false;
    in.fallback_event = false;
  }

  regs::Result apb_expected;

  struct ApbResult {
    uint32_t rdata;
    bool err;
    int cycles;
  };

  // one apb transfer; registers are checked against the model here
  ApbResult apb(bool write, uint32_t addr, uint32_t wdata = 0, uint32_t strb = 0xF,
                int limit = 200) {
    psel = true;
    penable = false;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 0;
    bool is_reg = (addr & ~0xFFFu) == kRegsBase;
    tick();
    penable = true;
    int cycles = 1;
    ApbResult res = {0, false, 0};
    while (cycles < limit) {
      drive();
      dut->clk = 0;
      dut->eval();
      bool ready = dut->apb_pready;
      res.rdata = dut->apb_prdata;
      res.err = dut->apb_pslverr;
      if (is_reg && cycles == 1) {
        log->check(ready, "register access at %05x not zero-wait", addr);
      }
      tick();
      cycles++;
      if (ready) break;
    }
    psel = false;
    penable = false;
    res.cycles = cycles;
    if (is_reg) {
      log->check(res.err == apb_expected.err, "apb %s %05x pslverr %d expected %d",
                 write ? "write" : "read", addr, res.err, apb_expected.err);
      if (!write && !res.err)
        log->check(res.rdata == apb_expected.rdata, "apb read %05x = %08x expected %08x", addr,
                   res.rdata, apb_expected.rdata);
    }
    return res;
  }

  ApbResult reg_read(uint32_t off) { return apb(false, kRegsBase + off); }
  ApbResult reg_write(uint32_t off, uint32_t data, uint32_t strb = 0xF) {
    return apb(true, kRegsBase + off, data, strb);
  }

  // core access through the gate port
  regs::Result core(bool write, uint32_t off, uint32_t wdata = 0) {
    core_valid = true;
    core_write = write;
    core_addr = off;
    core_wdata = wdata;
    int guard = 0;
    do {
      tick();
    } while (!core_granted && ++guard < 20);
    core_valid = false;
    regs::Result expected = core_expected;
    tick();
    return expected;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void power_on_reset() {
    dut->por_n = 0;
    in.rst_n = false;
    for (int i = 0; i < 3; i++) tick();
    dut->por_n = 1;
    in.rst_n = true;
    model.power_on();
  }

  void functional_reset(int cycles = 3) {
    in.rst_n = false;
    for (int i = 0; i < cycles; i++) tick();
    in.rst_n = true;
  }

  void start_run() {
    in.init_done = true;
    reg_write(regs::kCtrl, 1);
  }
};
