#include "regs_bench.h"

namespace {

using regs::kAllOffsets;

void test_reset_values(TestLog& log, uint32_t seed) {
  log.begin("reset_values");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.idle(2);
  for (uint32_t off : kAllOffsets) b.reg_read(off);
  // holes in the register space and addresses outside every region
  const uint32_t holes[] = {0x20000 + 0x09C, 0x20000 + 0x100, 0x20000 + 0xFFC, 0x20002,
                            0x21000, 0x30000, 0x3FFFC};
  for (uint32_t addr : holes) {
    RegsBench::ApbResult r = b.apb(false, addr);
    log.check(r.err, "read of %05x not refused", addr);
    r = b.apb(true, addr, 0x12345678);
    log.check(r.err, "write of %05x not refused", addr);
  }
  log.end();
}

void test_access_types(TestLog& log, uint32_t seed) {
  log.begin("access_types");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.in.init_done = true;
  // every register with random data, then the whole map read back
  for (int round = 0; round < 4; round++) {
    for (uint32_t off : kAllOffsets) {
      if (off == regs::kSafeReq || off == regs::kLock) continue;
      uint32_t data = b.rng();
      if (off == regs::kCkptInterval) data = 200 + b.rand(4000);
      if (off == regs::kBusTimeout) data = b.rand(40);
      if (off == regs::kCtrl) data &= ~1u;
      b.reg_write(off, data);
      b.reg_write(off, data, 1u << b.rand(4));
    }
    for (uint32_t off : kAllOffsets) b.reg_read(off);
  }
  log.end();
}

void test_lock(TestLog& log, uint32_t seed) {
  log.begin("lock_sequence");
  RegsBench b(&log, seed);
  b.power_on_reset();
  // interrupted sequences do not lock
  b.reg_write(regs::kLock, regs::kLockKey1);
  b.reg_write(regs::kScrubInterval, 77);
  b.reg_write(regs::kLock, regs::kLockKey2);
  b.reg_write(regs::kLock, regs::kLockKey2);
  b.reg_write(regs::kLock, regs::kLockKey1);
  b.reg_write(regs::kLock, regs::kLockKey1);
  b.reg_write(regs::kLock, 0);
  b.reg_write(regs::kLock, regs::kLockKey2);
  log.check(!b.model.locked, "model locked by a broken sequence");
  b.reg_read(regs::kLock);
  // a refused write between the keys breaks the sequence too
  b.reg_write(regs::kLock, regs::kLockKey1);
  b.reg_write(regs::kId, 0);
  b.reg_write(regs::kLock, regs::kLockKey2);
  b.reg_read(regs::kLock);
  // the real sequence, from the core port for the second key
  b.reg_write(regs::kLock, regs::kLockKey1);
  b.core(true, regs::kLock, regs::kLockKey2);
  log.check(b.model.locked, "model not locked");
  b.reg_read(regs::kLock);
  b.reg_read(regs::kStatus);
  // every safety setting is now refused and unchanged
  for (uint32_t off : kAllOffsets) {
    if (!regs::is_locked_config(off)) continue;
    uint32_t data = off == regs::kCkptInterval ? 512 : (off == regs::kBusTimeout ? 100 : 0x5A5A5A5Au);
    RegsBench::ApbResult r = b.reg_write(off, data);
    log.check(r.err, "locked register %03x written", off);
    regs::Result c = b.core(true, off, data);
    log.check(c.err, "locked register %03x written by the core", off);
    b.reg_read(off);
  }
  // others stay writable
  b.reg_write(regs::kScrubInterval, 4242);
  b.reg_read(regs::kScrubInterval);
  // the lock survives a functional reset and clears with power-on reset
  b.functional_reset();
  b.reg_read(regs::kLock);
  b.power_on_reset();
  b.reg_read(regs::kLock);
  log.end();
}

void test_ranges_and_run(TestLog& log, uint32_t seed) {
  log.begin("ranges_mode_run");
  RegsBench b(&log, seed);
  b.power_on_reset();
  const uint32_t intervals[] = {0, 255, 256, 1000, 4096, 4097, 0xFFFFFFFF};
  for (uint32_t v : intervals) {
    b.reg_write(regs::kCkptInterval, v);
    b.reg_read(regs::kCkptInterval);
  }
  const uint32_t timeouts[] = {0, 15, 16, 17, 0xFFFFFFFF};
  for (uint32_t v : timeouts) {
    b.reg_write(regs::kBusTimeout, v);
    b.reg_read(regs::kBusTimeout);
  }
  // run before init is refused, mode is writable until run
  b.reg_write(regs::kCtrl, 1);
  b.reg_write(regs::kMode, 1);
  b.reg_read(regs::kMode);
  b.in.init_done = true;
  b.reg_write(regs::kCtrl, 3);
  b.reg_write(regs::kMode, 0);
  b.reg_read(regs::kMode);
  b.reg_write(regs::kCtrl, 0);
  b.reg_read(regs::kCtrl);
  b.idle(10);
  b.reg_read(regs::kRunCycles);
  b.functional_reset();
  b.reg_read(regs::kCtrl);
  b.reg_write(regs::kMode, 0);
  b.reg_read(regs::kMode);
  log.end();
}

// MODE.TRIPLE: written like SPLIT, never together with it, locked, power-on domain
void test_mode_triple(TestLog& log, uint32_t seed) {
  log.begin("mode_triple");
  RegsBench b(&log, seed);
  b.power_on_reset();
  const uint32_t values[] = {regs::kModeTriple, regs::kModeSplit | regs::kModeTriple, regs::kModeSplit,
                             0xFFFFFFFF, 0xFFFFFFFC, regs::kModeTriple | 0x100, 0};
  for (uint32_t v : values) {
    b.reg_write(regs::kMode, v);
    b.reg_read(regs::kMode);
    b.reg_read(regs::kStatus);
  }
  // a refused write of both bits leaves triple-core mode set
  b.reg_write(regs::kMode, regs::kModeTriple);
  RegsBench::ApbResult r = b.reg_write(regs::kMode, regs::kModeSplit | regs::kModeTriple);
  log.check(r.err, "MODE write with both bits accepted");
  regs::Result c = b.core(true, regs::kMode, regs::kModeSplit | regs::kModeTriple);
  log.check(c.err, "MODE write with both bits accepted from the core");
  b.reg_read(regs::kMode);
  // the mode takes effect at the release of a functional reset, and survives it
  b.idle(3);
  log.check(!b.model.triple_active, "triple-core mode in effect before a functional reset");
  b.functional_reset();
  log.check(b.model.triple_active, "triple-core mode not in effect after a functional reset");
  b.reg_read(regs::kMode);
  b.reg_read(regs::kStatus);
  // split mode is refused while triple-core mode is in effect
  log.check(b.reg_write(regs::kMode, regs::kModeSplit).err, "SPLIT set while triple-core mode is in effect");
  b.reg_read(regs::kMode);
  // a write during the reset takes effect at its release
  b.in.rst_n = false;
  b.idle(2);
  b.reg_write(regs::kMode, regs::kModeSplit);
  b.in.rst_n = true;
  b.reg_read(regs::kMode);
  b.in.rst_n = false;
  b.idle(1);
  b.reg_write(regs::kMode, regs::kModeTriple);
  b.in.rst_n = true;
  b.idle(1);
  b.start_run();
  log.check(b.reg_write(regs::kMode, 0).err, "MODE write while running accepted");
  b.reg_read(regs::kMode);
  b.functional_reset();
  b.reg_write(regs::kLock, regs::kLockKey1);
  b.reg_write(regs::kLock, regs::kLockKey2);
  log.check(b.reg_write(regs::kMode, regs::kModeSplit).err, "locked MODE written");
  b.reg_read(regs::kMode);
  b.reg_read(regs::kStatus);
  b.power_on_reset();
  b.reg_read(regs::kMode);
  b.reg_read(regs::kStatus);
  log.end();
}

// forward recovery status, counters by minority, and the fallback reason
void test_forward_status(TestLog& log, uint32_t seed) {
  log.begin("forward_status");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.reg_read(regs::kForwardStatus);
  b.in.forward = true;
  b.reg_read(regs::kStatus);
  b.in.forward = false;
  b.reg_read(regs::kStatus);
  for (int i = 0; i < 40; i++) {
    if (b.rand(3)) {
      b.in.forward_event = true;
      b.in.forward_minority = b.rand(3);
    }
    if (b.rand(3) == 0) {
      b.in.fallback_event = true;
      b.in.forward_fallback = 1 + b.rand(5);
    }
    b.in.forward = b.rand(2);
    b.tick();
    b.reg_read(regs::kForwardStatus);
    b.reg_read(regs::kStatus);
    b.reg_read(regs::kForwardCountMain + 4 * b.rand(3));
  }
  // read-only, and kept through a functional reset
  for (uint32_t off : {regs::kForwardStatus, regs::kForwardCountMain, regs::kForwardCountCheck,
                       regs::kForwardCountThird}) {
    log.check(b.reg_write(off, 0).err, "write of %03x accepted", off);
  }
  b.in.rst_n = false;
  b.idle(2);
  for (uint32_t off : {regs::kForwardStatus, regs::kForwardCountMain, regs::kForwardCountCheck,
                       regs::kForwardCountThird}) {
    b.reg_read(off);
  }
  b.in.rst_n = true;
  b.idle(1);
  b.power_on_reset();
  for (uint32_t off : {regs::kForwardStatus, regs::kForwardCountMain, regs::kForwardCountCheck,
                       regs::kForwardCountThird}) {
    b.reg_read(off);
  }
  log.end();
}

void test_window(TestLog& log, uint32_t seed) {
  log.begin("tcm_window");
  RegsBench b(&log, seed);
  b.power_on_reset();
  // nothing before init
  log.check(b.apb(true, 0x00010, 1).err, "window write before init accepted");
  log.check(b.apb(false, 0x10010).err, "window read before init accepted");
  b.in.init_done = true;
  // boot hold: writes and reads, with byte strobes and latency
  for (int i = 0; i < 40; i++) {
    b.win_latency = b.rand(6);
    uint32_t addr = (b.rand(2) << 16) | (b.rand(0x4000) << 2);
    uint32_t data = b.rng();
    uint32_t strb = b.rand(2) ? 0xF : 1 + b.rand(15);
    RegsBench::ApbResult w = b.apb(true, addr, data, strb);
    log.check(!w.err, "window write %05x refused", addr);
    RegsBench::ApbResult r = b.apb(false, addr);
    log.check(!r.err && r.rdata == b.tcm[addr], "window read %05x = %08x expected %08x", addr,
              r.rdata, b.tcm[addr]);
  }
  // injection applies to the next window write only
  b.reg_write(regs::kEccInject, 2);
  b.reg_read(regs::kEccInject);
  int seen = b.inject_seen;
  b.apb(false, 0x00100);
  log.check(b.inject_seen == seen, "injection taken by a read");
  b.apb(true, 0x00100, 7);
  log.check(b.inject_seen == seen + 1 && b.last_inject == 2, "injection not applied");
  b.reg_read(regs::kEccInject);
  b.apb(true, 0x00104, 7);
  log.check(b.inject_seen == seen + 1, "injection applied twice");
  // error response from the tcm
  b.win_err_next = true;
  log.check(b.apb(false, 0x00100).err, "tcm error not returned as pslverr");
  b.win_err_next = false;
  // running: writes refused, reads allowed
  b.start_run();
  log.check(b.apb(true, 0x00200, 5).err, "window write while running accepted");
  log.check(!b.apb(false, 0x00200).err, "window read while running refused");
  log.end();
}

void test_functional_reset(TestLog& log, uint32_t seed) {
  log.begin("functional_reset_alone");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.in.init_done = true;
  b.reg_write(regs::kBootAddr, 0x80001000);
  b.reg_write(regs::kWdgMax, 5000);
  b.reg_write(regs::kErrpinPeriod, 64);
  b.reg_write(regs::kScrubInterval, 99);
  b.reg_write(regs::kEccInject, 1);
  b.in.src = 1u << regs::kBusTimeout_;
  b.in.bus_addr = 0x40001230;
  b.idle(2);
  b.start_run();
  b.idle(20);
  // during the reset: power-on registers answer, everything else is refused
  b.in.rst_n = false;
  b.idle(2);
  for (uint32_t off : kAllOffsets) b.reg_read(off);
  log.check(b.apb(false, 0x00000).err, "window read during reset accepted");
  b.reg_write(regs::kBootAddr, 0x80002000);
  b.reg_write(regs::kCtrl, 1);
  b.in.rst_n = true;
  // first cycle after the release
  b.reg_read(regs::kScrubInterval);
  for (uint32_t off : kAllOffsets) b.reg_read(off);
  b.functional_reset(1);
  b.reg_write(regs::kScrubInterval, 12);
  b.reg_read(regs::kScrubInterval);
  // first cycle after power-on reset
  b.power_on_reset();
  b.reg_read(regs::kBootAddr);
  for (uint32_t off : kAllOffsets) b.reg_read(off);
  log.end();
}

void test_reset_mid_window(TestLog& log, uint32_t seed) {
  log.begin("reset_mid_window");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.in.init_done = true;
  b.win_latency = 30;
  // the functional reset asserts while the window waits for the tcm
  b.psel = true;
  b.penable = false;
  b.pwrite = false;
  b.paddr = 0x00040;
  b.tick();
  b.penable = true;
  b.idle(5);
  b.in.rst_n = false;
  bool done = false;
  for (int i = 0; i < 10 && !done; i++) {
    b.drive();
    b.dut->clk = 0;
    b.dut->eval();
    if (b.dut->apb_pready) {
      log.check(b.dut->apb_pslverr, "interrupted window read not refused");
      done = true;
    }
    b.tick();
  }
  log.check(done, "window transfer hung across the reset");
  b.psel = false;
  b.penable = false;
  b.in.rst_n = true;
  b.tick();
  b.win_latency = 1;
  log.check(!b.apb(false, 0x00040).err, "window read after reset refused");
  log.end();
}

void test_por_mid_transfer(TestLog& log, uint32_t seed) {
  log.begin("por_mid_transfer");
  RegsBench b(&log, seed);
  b.power_on_reset();
  // the setup phase falls into the power-on reset, the access phase after its release
  b.psel = true;
  b.penable = false;
  b.pwrite = false;
  b.paddr = RegsBench::kRegsBase + kAllOffsets[0];
  b.dut->por_n = 0;
  b.in.rst_n = false;
  b.tick();
  b.tick();
  b.dut->por_n = 1;
  b.in.rst_n = true;
  b.model.power_on();
  b.penable = true;
  bool done = false;
  for (int i = 0; i < 6 && !done; i++) {
    b.drive();
    b.dut->clk = 0;
    b.dut->eval();
    if (b.dut->apb_pready) {
      log.check(b.dut->apb_pslverr && b.dut->apb_prdata == 0, "access phase without setup not refused");
      done = true;
    }
    b.tick();
  }
  log.check(done, "access phase without its setup phase never answered");
  b.psel = false;
  b.penable = false;
  b.tick();
  b.reg_read(kAllOffsets[0]);
  log.end();
}

void test_apb_core_same_cycle(TestLog& log, uint32_t seed) {
  log.begin("apb_and_core_same_register");
  RegsBench b(&log, seed);
  b.power_on_reset();
  // the apb access is taken in its setup cycle, the core one cycle later, so the core wins
  b.core_valid = true;
  b.core_write = true;
  b.core_addr = regs::kScrubInterval;
  b.core_wdata = 2222;
  b.psel = true;
  b.pwrite = true;
  b.pstrb = 0xF;
  b.paddr = RegsBench::kRegsBase + regs::kScrubInterval;
  b.pwdata = 1111;
  b.tick();
  log.check(!b.core_granted, "core granted beside an apb access");
  b.penable = true;
  b.tick();
  log.check(b.core_granted, "core not granted in the access phase");
  b.core_valid = false;
  b.psel = false;
  b.penable = false;
  b.tick();
  b.reg_read(regs::kScrubInterval);
  log.check(b.model.scrub_interval == 2222, "model order");
  // core reads and refusals through the same map
  b.core(false, regs::kId);
  b.core(false, 0x200);
  b.core(true, regs::kStatus, 1);
  b.core(true, regs::kCtrl, 1);
  b.core(true, regs::kWdgKick, 5);
  log.end();
}

void test_w1c_against_fault(TestLog& log, uint32_t seed) {
  log.begin("w1c_against_new_fault");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.in.src = (1u << regs::kTcmCorr) | (1u << regs::kBusError);
  b.tick();
  b.idle(2);
  b.reg_read(regs::kFaultStatus);
  // the clear pulse reaches fault collection in the access cycle, together with a new report
  b.psel = true;
  b.pwrite = true;
  b.pstrb = 0xF;
  b.paddr = RegsBench::kRegsBase + regs::kFaultStatus;
  b.pwdata = regs::kSourceMask;
  b.tick();
  b.penable = true;
  b.in.src = 1u << regs::kTcmCorr;
  b.tick();
  b.psel = false;
  b.penable = false;
  b.idle(2);
  b.reg_read(regs::kFaultStatus);
  log.check(b.model.status == (1u << regs::kTcmCorr), "model status %04x", b.model.status);
  log.end();
}

void test_w1c_in_write_cycle(TestLog& log, uint32_t seed) {
  log.begin("w1c_takes_effect_in_write_cycle");
  RegsBench b(&log, seed);
  b.power_on_reset();
  const uint32_t corr = 1u << regs::kTcmCorr;
  const uint32_t bus = 1u << regs::kBusError;
  b.in.src = corr | bus;
  b.tick();
  b.idle(2);
  // a new report of the same source in the cycle the clear takes effect wins
  b.psel = true;
  b.pwrite = true;
  b.pstrb = 0xF;
  b.paddr = RegsBench::kRegsBase + regs::kFaultStatus;
  b.pwdata = corr | bus;
  b.in.src = corr;
  b.tick();
  b.penable = true;
  b.tick();
  b.psel = false;
  b.penable = false;
  b.idle(2);
  uint32_t status = b.reg_read(regs::kFaultStatus).rdata;
  log.check(status == corr, "status %04x after clear and new fault, expected %04x", status, corr);
  // a core read beside the apb clear is served a cycle later and sees the cleared bit
  b.in.src = bus;
  b.tick();
  b.idle(2);
  b.psel = true;
  b.pwrite = true;
  b.pstrb = 0xF;
  b.paddr = RegsBench::kRegsBase + regs::kFaultStatus;
  b.pwdata = bus;
  b.core_valid = true;
  b.core_write = false;
  b.core_addr = regs::kFaultStatus;
  b.tick();
  b.penable = true;
  b.tick();
  log.check(b.core_granted, "core read not granted in the access phase");
  b.core_valid = false;
  b.psel = false;
  b.penable = false;
  b.drive();
  b.dut->clk = 0;
  b.dut->eval();
  log.check(b.dut->reg0_rsp_valid && (b.dut->reg0_rsp_rdata & bus) == 0,
            "core read beside the clear returned %08x", b.dut->reg0_rsp_rdata);
  b.tick();
  b.idle(2);
  log.end();
}

void test_two_cores(TestLog& log, uint32_t seed) {
  log.begin("two_cores_and_apb");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.in.init_done = true;
  int served[2] = {0, 0};
  bool apb_busy = false;
  int apb_phase = 0;
  for (int i = 0; i < 4000; i++) {
    // each core holds a request until it is granted, then waits for its response
    if (!b.core_valid && b.rand(3) == 0) {
      b.core_valid = true;
      b.core_write = b.rand(2);
      b.core_addr = regs::kAllOffsets[b.rand(35)];
      b.core_wdata = b.rand(2) ? b.rng() : b.rand(5000);
      if (b.core_addr == regs::kSafeReq || b.core_addr == regs::kWdgCtrl) b.core_wdata = 0;
    }
    if (!b.core1_valid && b.rand(3) == 0) {
      b.core1_valid = true;
      b.core1_write = b.rand(2);
      b.core1_addr = regs::kAllOffsets[b.rand(35)];
      b.core1_wdata = b.rand(2) ? b.rng() : b.rand(5000);
      if (b.core1_addr == regs::kSafeReq || b.core1_addr == regs::kWdgCtrl) b.core1_wdata = 0;
    }
    // apb register transfers, often back to back
    if (apb_busy && apb_phase == 1) {
      apb_busy = false;
      b.psel = false;
      b.penable = false;
    }
    if (!apb_busy && b.rand(3) != 0) {
      apb_busy = true;
      apb_phase = 0;
      b.psel = true;
      b.penable = false;
      b.pwrite = b.rand(2);
      b.paddr = RegsBench::kRegsBase + regs::kAllOffsets[b.rand(35)];
      b.pwdata = b.rand(5000);
      b.pstrb = 0xF;
      if (b.paddr == RegsBench::kRegsBase + regs::kSafeReq) b.pwdata = 0;
    } else if (apb_busy && apb_phase == 0) {
      b.penable = true;
      apb_phase = 1;
    }
    b.tick();
    if (b.core_granted) {
      b.core_valid = false;
      served[0]++;
    }
    if (b.core1_granted) {
      b.core1_valid = false;
      served[1]++;
    }
  }
  log.check(served[0] > 800 && served[1] > 800, "served %d and %d", served[0], served[1]);
  log.end();
}

void test_random_traffic(TestLog& log, uint32_t seed) {
  log.begin("random_register_traffic_" + std::to_string(seed));
  RegsBench b(&log, seed);
  b.power_on_reset();
  for (int i = 0; i < 3000; i++) {
    uint32_t pick = b.rand(100);
    uint32_t off = kAllOffsets[b.rand(sizeof(kAllOffsets) / sizeof(kAllOffsets[0]))];
    uint32_t data = b.rand(2) ? b.rng() : b.rand(5000);
    if (off == regs::kSafeReq || off == regs::kWdgCtrl || off == regs::kFaultIrqEn) data = 0;
    if (pick < 35) {
      b.reg_read(off);
    } else if (pick < 60) {
      b.reg_write(off, data);
    } else if (pick < 75) {
      b.core(b.rand(2), off, data);
    } else if (pick < 80) {
      b.in.src = b.rng() & regs::kCorrectedMask;
      b.in.ecc_addr = b.rng();
      b.in.bus_addr = b.rng();
      b.tick();
    } else if (pick < 83) {
      b.functional_reset(1 + b.rand(3));
    } else if (pick < 85) {
      b.in.init_done = !b.in.init_done;
    } else if (pick < 87) {
      b.reg_write(regs::kLock, b.rand(2) ? regs::kLockKey1 : regs::kLockKey2);
    } else if (pick < 90) {
      b.in.forward = b.rand(2);
      b.in.forward_event = b.rand(2);
      b.in.forward_minority = b.rand(4);
      b.in.fallback_event = b.rand(2);
      b.in.forward_fallback = b.rand(8);
      b.tick();
    } else {
      b.in.ckpt_valid = b.rand(2);
      b.in.ckpt_hold = b.rand(2);
      b.idle(1 + b.rand(3));
    }
  }
  log.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_from_args(argc, argv, 1);
  TestLog log;
  test_reset_values(log, seed);
  test_access_types(log, seed);
  test_lock(log, seed);
  test_ranges_and_run(log, seed);
  test_mode_triple(log, seed);
  test_forward_status(log, seed);
  test_window(log, seed);
  test_functional_reset(log, seed);
  test_reset_mid_window(log, seed);
  test_por_mid_transfer(log, seed);
  test_apb_core_same_cycle(log, seed);
  test_w1c_against_fault(log, seed);
  test_w1c_in_write_cycle(log, seed);
  test_two_cores(log, seed);
  test_random_traffic(log, seed * 7 + 1);
  test_random_traffic(log, seed * 7 + 2);
  return log.finish("tb_regs");
}
