#include "regs_bench.h"

namespace {

// cycles until safe_state rises, or -1
int cycles_to_safe(RegsBench& b, int limit) {
  for (int i = 0; i < limit; i++) {
    b.drive();
    b.dut->clk = 0;
    b.dut->eval();
    if (b.dut->safe_state) return i;
    b.tick();
  }
  return -1;
}

void test_classes(TestLog& log, uint32_t seed) {
  log.begin("classes_and_irq");
  RegsBench b(&log, seed);
  for (int source = 0; source < regs::kSources; source++) {
    for (uint32_t enable = 0; enable < 4; enable++) {
      b.power_on_reset();
      b.reg_write(regs::kFaultIrqEn, enable);
      b.in.src = 1u << source;
      b.in.ecc_addr = 0x80010000 + source * 8;
      b.in.bus_addr = 0x40000000 + source * 4;
      b.tick();
      b.idle(3);
      bool fatal = (regs::kFatalMask >> source) & 1;
      log.check(b.dut->safe_state == fatal, "source %d safe_state %d", source, b.dut->safe_state);
      bool irq = (((regs::kCorrectedMask >> source) & 1) && (enable & 1)) ||
                 (((regs::kRecoveredMask >> source) & 1) && (enable & 2));
      log.check(b.dut->fault_irq == irq, "source %d enable %u irq %d", source, enable,
                b.dut->fault_irq);
      b.reg_read(regs::kFaultStatus);
      b.reg_read(regs::kFaultFirst);
      b.reg_read(regs::kEccAddr);
      b.reg_read(regs::kBusErrAddr);
      b.reg_read(regs::kAlarmCount);
      b.reg_read(regs::kRollbackCount);
      b.reg_read(regs::kCorrCount);
      // clearing the status drops the interrupt
      b.reg_write(regs::kFaultStatus, 1u << source);
      b.idle(2);
      log.check(!b.dut->fault_irq, "source %d irq after clear", source);
      b.reg_read(regs::kFaultStatus);
    }
  }
  // the first fatal source is kept, later ones only set status
  b.power_on_reset();
  b.in.src = (1u << regs::kTcmUncorr) | (1u << regs::kLogUncorr);
  b.tick();
  b.in.src = 1u << 4;
  b.tick();
  b.idle(2);
  b.reg_read(regs::kFaultFirst);
  b.reg_write(regs::kFaultStatus, regs::kSourceMask);
  b.reg_read(regs::kFaultFirst);
  b.reg_read(regs::kStatus);
  log.end();
}

// each escalation rule with a cause bit of its own sets ESCALATED in the same cycle
void test_escalation_causes(TestLog& log, uint32_t seed) {
  log.begin("escalation_causes");
  for (int cause : {regs::kRbWindow, regs::kRbLimit, regs::kRbMismatch}) {
    RegsBench b(&log, seed + cause);
    b.power_on_reset();
    b.in.src = 1u << cause;
    b.tick();
    log.check(b.dut->safe_state, "cause %d: safe_state not set with the status bit", cause);
    b.idle(2);
    const uint32_t both = (1u << cause) | (1u << regs::kEscalated);
    uint32_t status = b.reg_read(regs::kFaultStatus).rdata;
    uint32_t first = b.reg_read(regs::kFaultFirst).rdata;
    log.check(status == both, "cause %d: FAULT_STATUS %05x expected %05x", cause, status, both);
    log.check(first == both, "cause %d: FAULT_FIRST %05x expected %05x", cause, first, both);

    // the two bits clear separately, and FAULT_FIRST keeps both
    b.reg_write(regs::kFaultStatus, 1u << regs::kEscalated);
    status = b.reg_read(regs::kFaultStatus).rdata;
    log.check(status == (1u << cause), "cause %d: FAULT_STATUS %05x after clearing ESCALATED", cause, status);
    b.reg_write(regs::kFaultStatus, 0xFFFFFFFFu);
    status = b.reg_read(regs::kFaultStatus).rdata;
    first = b.reg_read(regs::kFaultFirst).rdata;
    log.check(status == 0, "cause %d: FAULT_STATUS %05x after clearing all", cause, status);
    log.check(first == both, "cause %d: FAULT_FIRST %05x after the clear", cause, first);
  }

  // a later cause while in the safe state sets status only
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.in.src = 1u << regs::kTcmUncorr;
  b.tick();
  b.idle(2);
  b.in.src = 1u << regs::kRbMismatch;
  b.tick();
  b.idle(2);
  uint32_t status = b.reg_read(regs::kFaultStatus).rdata;
  uint32_t first = b.reg_read(regs::kFaultFirst).rdata;
  const uint32_t all = (1u << regs::kTcmUncorr) | (1u << regs::kRbMismatch) | (1u << regs::kEscalated);
  log.check(status == all, "FAULT_STATUS %05x expected %05x", status, all);
  log.check(first == (1u << regs::kTcmUncorr), "FAULT_FIRST %05x after a later escalation", first);
  log.end();
}

void test_reaction_timer(TestLog& log, uint32_t seed) {
  log.begin("reaction_timer");
  const uint32_t timeout = 50;
  // no acknowledge: reaction fault, safe state two cycles after the timeout
  {
    RegsBench b(&log, seed);
    b.power_on_reset();
    b.reg_write(regs::kReactTimeout, timeout);
    b.reg_write(regs::kFaultIrqEn, 2);
    b.in.src = 1u << regs::kRecovered;
    b.tick();
    int safe_after = cycles_to_safe(b, 200);
    log.check(safe_after == int(timeout) + 1, "safe %d cycles after the recovered fault",
              safe_after + 1);
    b.idle(2);
    b.reg_read(regs::kFaultStatus);
    b.reg_read(regs::kFaultFirst);
  }
  // acknowledge in time, at every offset through the timeout
  for (uint32_t at : {1u, 10u, timeout - 3, timeout - 2}) {
    RegsBench b(&log, seed + at);
    b.power_on_reset();
    b.reg_write(regs::kReactTimeout, timeout);
    b.in.src = 1u << regs::kRecovered;
    b.tick();
    b.idle(at);
    b.reg_write(regs::kFaultAck, 0);
    b.idle(100);
    log.check(!b.dut->safe_state, "ack %u cycles after the fault did not stop the timer", at);
  }
  // too late
  {
    RegsBench b(&log, seed);
    b.power_on_reset();
    b.reg_write(regs::kReactTimeout, timeout);
    b.in.src = 1u << regs::kRecovered;
    b.tick();
    b.idle(timeout - 1);
    b.reg_write(regs::kFaultAck, 0);
    b.idle(10);
    log.check(b.dut->safe_state, "late ack stopped the timer");
  }
  // a second recovered fault while running does not extend the deadline
  {
    RegsBench b(&log, seed);
    b.power_on_reset();
    b.reg_write(regs::kReactTimeout, timeout);
    b.in.src = 1u << regs::kRecovered;
    b.tick();
    b.idle(20);
    b.in.src = 1u << regs::kRecovered;
    b.tick();
    int safe_after = cycles_to_safe(b, 200);
    log.check(safe_after == int(timeout) - 20, "second fault moved the deadline (%d)", safe_after);
  }
  // a forward recovery starts the timer like a rollback, and a rollback after it keeps the deadline
  {
    RegsBench b(&log, seed);
    b.power_on_reset();
    b.reg_write(regs::kReactTimeout, timeout);
    b.reg_write(regs::kFaultIrqEn, 2);
    b.in.src = 1u << regs::kForward;
    b.tick();
    b.idle(5);
    b.in.src = 1u << regs::kRecovered;
    b.tick();
    int safe_after = cycles_to_safe(b, 200);
    log.check(safe_after == int(timeout) - 5, "forward recovery deadline (%d)", safe_after);
    b.idle(2);
    b.reg_read(regs::kFaultStatus);
    b.reg_read(regs::kFaultFirst);
    b.reg_read(regs::kRollbackCount);
  }
  log.end();
}

void test_error_pin(TestLog& log, uint32_t seed) {
  log.begin("error_pin");
  RegsBench b(&log, seed);
  b.power_on_reset();
  const uint32_t period = 12;
  b.reg_write(regs::kErrpinPeriod, period);
  b.idle(40);
  log.check(!b.dut->err_pin, "pin toggles before run");
  b.start_run();
  int last = -1;
  int toggles = 0;
  int prev = b.dut->err_pin;
  for (int i = 0; i < 200; i++) {
    b.tick();
    if (b.dut->err_pin != prev) {
      if (last >= 0) log.check(i - last == int(period), "toggle interval %d", i - last);
      last = i;
      toggles++;
      prev = b.dut->err_pin;
    }
  }
  log.check(toggles >= 15, "only %d toggles", toggles);
  // a fatal fault stops the pin low
  b.in.src = 1u << regs::kTcmUncorr;
  b.tick();
  b.idle(3);
  prev = b.dut->err_pin;
  for (int i = 0; i < 100; i++) {
    b.tick();
    log.check(b.dut->err_pin == 0, "pin moves after the fatal fault");
  }
  log.end();
}

void test_safe_request(TestLog& log, uint32_t seed) {
  log.begin("safe_state_request");
  RegsBench b(&log, seed);
  b.power_on_reset();
  b.reg_write(regs::kSafeReq, 0x12345678);
  b.idle(4);
  log.check(!b.dut->safe_state, "wrong key forced the safe state");
  b.core(true, regs::kSafeReq, regs::kSafeKey);
  b.idle(3);
  log.check(b.dut->safe_state, "key did not force the safe state");
  b.reg_read(regs::kFaultFirst);
  // sticky through a functional reset, cleared by power-on reset only
  b.functional_reset();
  b.idle(2);
  log.check(b.dut->safe_state, "safe state cleared by functional reset");
  b.power_on_reset();
  b.idle(2);
  log.check(!b.dut->safe_state, "safe state kept through power-on reset");
  log.end();
}

void test_counters_saturate(TestLog& log, uint32_t seed) {
  log.begin("counters_saturate");
  RegsBench b(&log, seed);
  b.power_on_reset();
  auto* root = b.dut->rootp;
  root->cw_bus_regs_tb__DOT__u_fault__DOT__flt_alarm_count = 0xFFFFFFFD;
  root->cw_bus_regs_tb__DOT__u_fault__DOT__flt_corr_count = 0xFFFFFFFE;
  b.model.alarm_count = 0xFFFFFFFD;
  b.model.corr_count = 0xFFFFFFFE;
  for (int i = 0; i < 4; i++) {
    b.in.src = (1u << regs::kAlarm) | (1u << regs::kTcmCorr);
    b.tick();
    b.reg_read(regs::kAlarmCount);
    b.reg_read(regs::kCorrCount);
  }
  log.check(b.model.alarm_count == 0xFFFFFFFF, "model alarm count %08x", b.model.alarm_count);

  // both alarms in one cycle count twice, up to the saturation
  const uint32_t starts[] = {0, 0xFFFFFFFD, 0xFFFFFFFE};
  for (uint32_t start : starts) {
    root->cw_bus_regs_tb__DOT__u_fault__DOT__flt_alarm_count = start;
    b.model.alarm_count = start;
    for (int i = 0; i < 3; i++) {
      b.in.src = (1u << regs::kAlarm) | (1u << regs::kAlarmThird);
      b.tick();
      b.reg_read(regs::kAlarmCount);
      b.in.src = 1u << regs::kAlarmThird;
      b.tick();
      b.reg_read(regs::kAlarmCount);
    }
  }

  // forward recovery counters
  root->cw_bus_regs_tb__DOT__u_regs__DOT__forward_count_main_q = 0xFFFFFFFE;
  root->cw_bus_regs_tb__DOT__u_regs__DOT__forward_count_check_q = 0xFFFFFFFE;
  root->cw_bus_regs_tb__DOT__u_regs__DOT__forward_count_third_q = 0xFFFFFFFE;
  for (uint32_t minority = 0; minority < 3; minority++) b.model.forward_count[minority] = 0xFFFFFFFE;
  for (int i = 0; i < 9; i++) {
    b.in.forward_event = true;
    b.in.forward_minority = i % 3;
    b.tick();
    b.reg_read(regs::kForwardCountMain + 4 * (i % 3));
  }
  log.check(b.model.forward_count[2] == 0xFFFFFFFF, "model forward count %08x",
            b.model.forward_count[2]);
  log.end();
}

void test_watchdog(TestLog& log, uint32_t seed) {
  log.begin("watchdog");
  const uint32_t wmin = 20, wmax = 100;
  // enabled long before run, no expiry while in boot hold
  {
    RegsBench b(&log, seed);
    b.power_on_reset();
    b.reg_write(regs::kWdgMin, wmin);
    b.reg_write(regs::kWdgMax, wmax);
    b.reg_write(regs::kWdgCtrl, 1);
    b.idle(3 * wmax);
    log.check(!b.dut->safe_state, "watchdog expired before run");
    // run opens the first window, no kick: expiry exactly wmax cycles after it opens
    b.start_run();
    int safe_after = cycles_to_safe(b, 3 * wmax);
    log.check(safe_after == int(wmax), "expiry %d cycles after run", safe_after);
    log.check(b.dut->wdg_safe, "own safe path not asserted");
    b.idle(3);
    b.reg_read(regs::kFaultStatus);
    b.reg_read(regs::kFaultFirst);
  }
  // kicks inside the window keep it alive, from apb and the core
  {
    RegsBench b(&log, seed + 1);
    b.power_on_reset();
    b.reg_write(regs::kWdgMin, wmin);
    b.reg_write(regs::kWdgMax, wmax);
    b.reg_write(regs::kWdgCtrl, 1);
    b.start_run();
    for (int k = 0; k < 20; k++) {
      b.idle(wmin + b.rand(wmax - wmin - 10));
      if (k & 1) {
        b.reg_write(regs::kWdgKick, regs::kKickKey);
      } else {
        b.core(true, regs::kWdgKick, regs::kKickKey);
      }
    }
    log.check(!b.dut->safe_state, "good kicks expired the watchdog");
    // a wrong key is not a kick
    b.reg_write(regs::kWdgKick, 0);
    int safe_after = cycles_to_safe(b, 3 * wmax);
    log.check(safe_after > 0, "wrong key kept the watchdog alive");
  }
  // early kick
  {
    RegsBench b(&log, seed + 2);
    b.power_on_reset();
    b.reg_write(regs::kWdgMin, wmin);
    b.reg_write(regs::kWdgMax, wmax);
    b.reg_write(regs::kWdgCtrl, 1);
    b.start_run();
    b.idle(wmin + 5);
    b.reg_write(regs::kWdgKick, regs::kKickKey);
    b.idle(3);
    log.check(!b.dut->safe_state, "kick in the window faulted");
    b.reg_write(regs::kWdgKick, regs::kKickKey);
    b.idle(3);
    log.check(b.dut->safe_state && b.dut->wdg_safe, "early kick not caught");
    b.reg_read(regs::kFaultStatus);
  }
  // a functional reset pauses the watchdog until run is set again
  {
    RegsBench b(&log, seed + 3);
    b.power_on_reset();
    b.reg_write(regs::kWdgMax, wmax);
    b.reg_write(regs::kWdgCtrl, 1);
    b.start_run();
    b.idle(wmax / 2);
    b.functional_reset();
    b.idle(3 * wmax);
    log.check(!b.dut->safe_state, "watchdog expired during the reload");
    b.start_run();
    b.idle(wmax + 5);
    log.check(b.dut->safe_state, "watchdog did not restart at run");
  }
  log.end();
}

// a kick write set up in cycle c counts in c + 1; from the return of a write the next setup is
// two cycles on, so idle(k) before a kick puts it k + 2 cycles into the window
void test_watchdog_bounds(TestLog& log, uint32_t seed) {
  log.begin("watchdog_window_bounds");
  const uint32_t wmin = 20, wmax = 60;
  for (int early = 0; early < 2; early++) {
    RegsBench b(&log, seed + early);
    b.power_on_reset();
    b.reg_write(regs::kWdgMin, wmin);
    b.reg_write(regs::kWdgMax, wmax);
    b.reg_write(regs::kWdgCtrl, 1);
    b.start_run();
    b.idle(wmin - 2);
    b.reg_write(regs::kWdgKick, regs::kKickKey);
    b.idle(wmax - 2);
    b.reg_write(regs::kWdgKick, regs::kKickKey);
    b.idle(2);
    log.check(!b.dut->safe_state, "kicks at the window edges faulted");
    b.idle(wmin - 2 - 2 - (early ? 1 : 0));
    b.reg_write(regs::kWdgKick, regs::kKickKey);
    b.idle(3);
    log.check(b.dut->safe_state == bool(early), "kick %s the window start: safe %d",
              early ? "one cycle before" : "at", b.dut->safe_state);
  }
  log.end();
}

// without a kick the timeout is in cycle s + WDG_MAX, also for the smallest maxima
void test_watchdog_small_max(TestLog& log, uint32_t seed) {
  log.begin("watchdog_small_max");
  for (uint32_t wmax : {0u, 1u, 2u}) {
    RegsBench b(&log, seed + wmax);
    b.power_on_reset();
    b.reg_write(regs::kWdgMax, wmax);
    b.reg_write(regs::kWdgCtrl, 1);
    b.start_run();
    int safe_after = cycles_to_safe(b, 20);
    log.check(safe_after == int(wmax), "WDG_MAX %u: expiry %d cycles after run", wmax, safe_after);
    b.idle(3);
    log.check(b.dut->wdg_safe, "WDG_MAX %u: own safe path not asserted", wmax);
    b.reg_read(regs::kFaultStatus);
  }
  log.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_from_args(argc, argv, 1);
  TestLog log;
  test_classes(log, seed);
  test_escalation_causes(log, seed);
  test_reaction_timer(log, seed);
  test_error_pin(log, seed);
  test_safe_request(log, seed);
  test_counters_saturate(log, seed);
  test_watchdog(log, seed);
  test_watchdog_bounds(log, seed);
  test_watchdog_small_max(log, seed);
  return log.finish("tb_fault");
}
