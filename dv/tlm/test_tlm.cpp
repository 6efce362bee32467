#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "cw_tlm.h"

using namespace cw_tlm;

namespace {

std::vector<std::string> problems;

void expect(bool condition, const char *what) {
  if (!condition) problems.push_back(what);
}

// plays the main core and the gate against the model, one event per cycle
struct Player {
  Recovery model;
  uint64_t cycle = 10;
  uint64_t step = 0;

  explicit Player(uint32_t interval = 1024) : model(interval, true, 2) {}

  void idle(int cycles = 1) {
    cycle += cycles;
    model.advance(cycle);
  }

  void retire(int count = 1) {
    for (int i = 0; i < count; i++) {
      Recovery::Event event;
      event.step = step++;
      model.retire(cycle++, event);
    }
  }

  void trap(Recovery::Kind kind, int cause) {
    Recovery::Event event;
    event.step = step++;
    event.kind = kind;
    event.cause = cause;
    model.retire(cycle++, event);
  }

  uint64_t input_read(int csr, uint64_t live) {
    Recovery::Event event;
    event.step = step;
    event.input_read = true;
    event.csr = csr;
    event.value = live;
    Recovery::ReplayEntry entry;
    if (model.replay_active() && model.replay_next(entry) && entry.step == step) event.value = entry.value;
    step++;
    model.retire(cycle++, event);
    return event.value;
  }

  void store(uint32_t address, uint64_t old_data) {
    model.store(cycle, address, old_data);
    retire();
  }

  // periodic or forced checkpoint: cause, drain of two cycles, tap
  void checkpoint(Recovery::Cause cause = Recovery::kCauseInterval) {
    model.request(cycle, cause);
    model.hold(cycle + 1);
    cycle += 2;
    model.tap(cycle, step);
    cycle++;
  }

  void settle() { idle(6); }

  // device access with its forced checkpoint; the response comes after latency cycles
  void device(const Recovery::Request &request, int latency, bool error = false, bool retire_it = true) {
    model.present(cycle, request);
    model.hold(cycle + 1);
    model.tap(cycle + 1, step);
    cycle += 2;
    while (!model.can_commit(cycle) && cycle < 10000000) idle();
    model.commit(cycle);
    cycle += latency;
    model.respond(cycle, {0x1234, error});
    if (!retire_it) return;
    Recovery::Event event;
    event.step = step++;
    event.device = true;
    event.kind = error ? Recovery::kException : Recovery::kRetire;
    event.cause = error ? (request.write ? 7 : 5) : 0;
    model.retire(++cycle, event);
    cycle++;
  }

  void flip(int delay = 0) {
    model.divergence(cycle + delay);
    idle(delay + 5);
  }

  // restart after the rollback at the target step count
  void resume(int cycles = 40) {
    idle(cycles);
    model.flush(cycle);
    step = model.rollbacks().back().target_step;
  }

  // re-executed device access after a resume, answered from the record when armed
  bool reexecute(const Recovery::Request &request, bool error = false) {
    model.present(cycle, request);
    Recovery::Response response;
    bool answered = model.answered_from_record(request, response);
    if (!answered) {
      model.hold(cycle + 1);
      model.tap(cycle + 1, step);
      cycle += 2;
      while (!model.can_commit(cycle) && cycle < 10000000) idle();
      model.commit(cycle);
      model.respond(cycle + 3, {0, error});
      cycle += 3;
    }
    model.returned(++cycle);
    Recovery::Event event;
    event.step = step++;
    event.device = true;
    event.kind = error ? Recovery::kException : Recovery::kRetire;
    event.cause = error ? (request.write ? 7 : 5) : 0;
    model.retire(++cycle, event);
    cycle++;
    return answered;
  }

  bool clean() const { return model.escalations().empty() && model.violations().empty(); }
};

const Recovery::Request kLoad{false, 0x50002000u, 3, 0};
const Recovery::Request kStore{true, 0x50001000u, 3, 0x55};
const Recovery::Request kLoad2{false, 0x50000000u, 3, 0};

// rollback cases

void rb_record_irq_holdoff() {
  Player p;
  p.retire(20);
  p.checkpoint();
  p.settle();
  p.retire(5);
  p.device(kLoad, 300, false, false);

  // flip while the committed load waits, before its retirement is compared
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.record_armed, "record not armed after the rollback");
  expect(!rollback.replay, "replay set although the target is at the horizon");
  p.resume();
  expect(p.reexecute(kLoad), "re-executed load not answered from the record");
  p.trap(Recovery::kInterrupt, 7);
  p.retire(3);
  p.device(kStore, 5);
  p.retire(5);
  p.settle();
  expect(p.model.bus_transactions() == 2, "device accesses not issued exactly once each");
  expect(p.clean(), "escalation or violation");
  expect(p.model.fault_status() & (1u << kFaultRecovered), "RECOVERED not set");

  // rejected rule: the interrupt taken before the recorded load escalates
  Player q;
  q.retire(20);
  q.checkpoint();
  q.settle();
  q.device(kLoad, 300, false, false);
  q.flip();
  q.resume();
  q.trap(Recovery::kInterrupt, 7);
  expect(!q.model.escalations().empty() && q.model.escalations()[0].rule == 10,
         "interrupt ahead of the armed record did not escalate by rule 10");
}

void rb_error_then_store() {
  Player p;
  p.retire(10);
  p.device(kLoad, 4, true);
  p.device(kStore, 4);
  p.retire(4);
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.record_armed, "store record not armed");
  expect(rollback.target_step == 11, "target is not the store's own checkpoint");
  p.resume();
  expect(p.reexecute(kStore), "store not answered from the record");
  p.retire(10);
  p.settle();
  expect(p.model.bus_transactions() == 2, "one AXI read and one AXI write expected");
  expect(p.clean(), "escalation or violation");

  // rejected rule: reuse of the load's checkpoint for the handler store
  Player q;
  q.retire(10);
  q.device(kLoad, 4, true);
  q.model.present(q.cycle, kStore);
  q.model.reuse(q.cycle + 1, q.step);
  expect(!q.model.violations().empty(), "reuse at a different step count not flagged");
}

void rb_stale_record() {
  Player p(256);
  p.retire(10);
  p.trap(Recovery::kInterrupt, 11);
  p.device(kStore, 4);
  for (int k = 0; k < 4; k++) {
    p.retire(256);
    p.checkpoint();
    p.settle();
  }
  p.retire(30);
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  expect(!rollback.record_armed, "stale record armed after serial wrap");
  p.resume();
  p.retire(30);
  expect(!p.reexecute(kLoad2), "new load answered from a stale record");
  p.retire(5);
  p.settle();
  expect(p.model.bus_transactions() == 2, "store and load each once on AXI");
  expect(p.clean(), "escalation or violation");
}

void rb_mcycle_inhibit() {
  Player p;
  p.model.set_mcycle(777, true);
  p.retire(5);
  p.checkpoint();
  p.settle();
  uint64_t first = p.input_read(0xB00, p.model.mcycle());
  p.retire(20);
  uint64_t second = p.input_read(0xB00, p.model.mcycle());
  p.retire(20);
  p.flip();
  p.resume();
  expect(p.model.replay_active(), "replay not active");
  p.retire(0);
  uint64_t third = p.input_read(0xB00, p.model.mcycle());
  p.retire(20);
  uint64_t fourth = p.input_read(0xB00, p.model.mcycle());
  p.retire(21);
  uint64_t fifth = p.input_read(0xB00, p.model.mcycle());
  expect(first == 777 && second == 777 && third == 777 && fourth == 777 && fifth == 777,
         "mcycle moved with mcountinhibit.CY set");
  expect(p.clean(), "escalation or violation");
}

void rb_undo_after_boundary() {
  Player p;
  p.retire(10);
  p.checkpoint();
  p.store(0x80010100u, 41);
  p.retire(50);
  p.settle();
  p.retire(100);
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  bool found = false;
  for (const auto &entry : rollback.unwound) found |= entry.address == 0x80010100u && entry.old_data == 41;
  expect(found, "counter AMO after the boundary not unwound");
  expect(rollback.target_step == 10, "wrong target");
  expect(p.clean(), "escalation or violation");
}

void rb_replay_position() {
  Player p;
  p.retire(10);
  p.trap(Recovery::kInterrupt, 7);
  p.retire(1);
  p.checkpoint();
  uint64_t late_step = p.step;
  p.trap(Recovery::kInterrupt, 3);
  p.retire(30);
  p.settle();
  p.retire(10);
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.to_replay.size() == 1 && rollback.to_replay[0].step == late_step,
         "replay does not hold exactly the interrupt after the boundary");
  p.resume();
  p.trap(Recovery::kInterrupt, 3);
  p.retire(40);
  p.settle();
  expect(p.clean(), "escalation or violation");
  expect(!p.model.replay_active(), "replay still active past the horizon");
}

void rb_stream_stop() {
  Player p;
  p.retire(10);
  p.checkpoint();
  p.settle();
  p.retire(10);
  size_t recorded = p.model.replay_log_size();
  uint64_t last_good = p.step;

  // flipped store data at cycle t, then a trap entry that passes its own compare
  p.model.divergence(p.cycle);
  p.store(0x80010200u, 5);
  p.retire(1);
  p.trap(Recovery::kInterrupt, 11);
  p.idle(6);
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.horizon == last_good, "horizon is not the step after the last verified event");
  expect(p.model.replay_log_size() == recorded, "event after the failed compare reached the recorder");
  expect(p.model.replay_reserved() == recorded, "reserved entries of discarded events not released");
  p.resume();
  p.retire(20);
  p.settle();

  // second flip in a later interval
  p.checkpoint();
  p.settle();
  p.retire(20);
  p.flip();
  expect(p.model.rollbacks().size() == 2, "second rollback missing");
  expect(p.clean(), "escalation or violation");
}

void rb_untagged_record() {
  Player p(300);
  p.retire(10);
  p.device(kStore, 4);
  p.retire(300);
  p.checkpoint();
  p.settle();
  p.retire(20);
  p.flip();
  expect(!p.model.rollbacks().at(0).record_armed, "record of an older checkpoint armed");
  p.resume();
  p.retire(20);
  expect(!p.reexecute(kLoad2), "new device load answered from the record");
  p.settle();
  expect(p.model.bus_transactions() == 2, "each access once on AXI");
  expect(p.clean(), "escalation or violation");
}

void rb_replay_high_water() {
  Player p;
  p.retire(5);
  p.checkpoint();
  p.settle();
  for (int k = 0; k < 60; k++) {
    p.trap(Recovery::kInterrupt, 7);
    p.retire(2);
  }
  p.settle();
  size_t before = p.model.replay_log_size();
  expect(before == 60, "sixty interrupts not recorded");
  p.flip();
  p.resume();
  for (int k = 0; k < 60; k++) {
    p.trap(Recovery::kInterrupt, 7);
    p.retire(2);
  }
  p.settle();
  expect(p.model.replay_log_size() == before, "log grew during replay");
  expect(p.clean(), "escalation or violation");
}

void ckpt_freeze_wfi() {
  Player p;
  p.retire(10);
  p.checkpoint();  // boundary before the waiting wfi, two held cycles
  p.idle(40);
  p.trap(Recovery::kInterrupt, 7);
  p.retire(3);
  p.settle();
  expect(p.clean(), "violation with the boundary before wfi");

  // rejected rule: the boundary waits for the wfi to leave the memory stage
  Player q;
  q.retire(10);
  q.model.request(q.cycle, Recovery::kCauseInterval);
  q.model.hold(q.cycle + 1);
  q.cycle += 40;
  q.model.tap(q.cycle, q.step);
  expect(!q.model.violations().empty(), "freeze past 8 cycles not flagged");
}

void ckpt_request_while_tapped() {
  Player p;
  p.retire(10);
  p.checkpoint();
  uint32_t count = p.model.checkpoint_count();
  uint64_t presented = p.cycle;
  p.model.present(p.cycle, kLoad);
  expect(!p.model.can_commit(presented + 4 - 1), "committed before its compare");
  p.idle(4);
  p.model.reuse(p.cycle, p.step);
  while (!p.model.can_commit(p.cycle)) p.idle();
  expect(p.model.checkpoint_count() == count + 1, "CKPT_COUNT not incremented exactly once");
  p.model.commit(p.cycle);
  p.settle();
  expect(p.clean(), "escalation or violation");

  Player q;
  q.retire(10);
  q.checkpoint();
  q.model.present(q.cycle, kLoad);
  q.model.tap(q.cycle + 1, q.step);
  expect(!q.model.violations().empty(), "second tap while awaiting validation not flagged");
}

void gate_irq_during_access() {
  Player p;
  p.retire(10);
  p.device(kLoad, 200);
  p.trap(Recovery::kInterrupt, 11);
  p.retire(3);
  p.settle();
  expect(p.model.bus_transactions() == 1, "one AXI read expected");
  expect(p.clean(), "violation");

  Player q;
  q.retire(10);
  q.device(kLoad, 200, false, false);
  q.trap(Recovery::kInterrupt, 11);
  expect(!q.model.violations().empty(), "interrupt while a device access is presented not flagged");
}

// escalation rules reachable without a core

void rb_second_alarm() {
  Player p;
  p.retire(10);
  p.checkpoint();
  p.settle();
  p.retire(20);
  p.flip();
  p.resume();
  p.retire(5);
  p.flip();
  expect(!p.model.escalations().empty() && p.model.escalations()[0].rule == 1, "second alarm in the window");
  expect(p.model.safe_state(), "no safe state after escalation");
}

void rb_replay_missed() {
  Player p;
  p.retire(10);
  p.checkpoint();
  p.settle();
  p.retire(5);
  p.trap(Recovery::kInterrupt, 7);
  p.retire(20);
  p.flip();
  p.resume();
  p.retire(10);
  expect(!p.model.escalations().empty() && p.model.escalations()[0].rule == 8, "missed replayed interrupt");
}


// island with the recovery units, driven one cycle at a time
struct Rig {
  Island island;
  uint64_t step = 0;

  static BuildConfig recovery_build() {
    BuildConfig build;
    build.recovery_built = true;
    return build;
  }

  Rig() : island(recovery_build()) {
    island.set_init_done(true);
    island.set_selftest_busy(false);
    write(kFaultIrqEn, 2);
    write(kReactTimeout, 50);
    write(kCtrl, 1);
  }

  Recovery &model() { return *island.recovery(); }
  uint64_t cycle() const { return island.cycle(); }
  void tick(int count = 1) {
    for (int i = 0; i < count; i++) island.tick();
  }
  void write(uint32_t offset, uint32_t data) {
    island.apb_write(offset, data);
    tick();
  }
  void retire(int count = 1, bool store = false) {
    for (int i = 0; i < count; i++) {
      Recovery::Event event;
      event.step = step++;
      event.store = store;
      model().retire(cycle(), event);
      tick();
    }
  }
  void event(Recovery::Kind kind, int cause, bool input_read = false, uint64_t value = 0) {
    Recovery::Event event;
    event.step = step++;
    event.kind = kind;
    event.cause = cause;
    event.input_read = input_read;
    event.csr = input_read ? 0xC01 : 0;
    event.value = value;
    model().retire(cycle(), event);
    tick();
  }
  // boundary with one held cycle, then validation four cycles after the tap
  void checkpoint() {
    model().hold(cycle());
    tick();
    model().tap(cycle(), step);
    tick(6);
  }
  // main output diverges in this cycle, alarm four cycles later; returns in the cycle after the alarm
  uint64_t flip() {
    uint64_t t = cycle();
    island.divergence(0);
    while (!island.alarm() && cycle() < t + 10) tick();
    tick();
    return cycle() - 1;
  }
  void resume(int halted = 30) {
    tick(halted);
    model().flush(cycle());
    tick(3);
    step = model().rollbacks().back().target_step;
  }
  bool bits(uint32_t expected) const { return island.fault_status() == expected; }
};

constexpr uint32_t bit(int source) { return 1u << source; }

void rb_recovered_timing() {
  Rig rig;
  rig.retire(40);
  rig.checkpoint();
  rig.retire(30, true);
  uint64_t t = rig.cycle();
  rig.island.divergence(0);
  rig.tick(4);
  uint64_t alarm = rig.cycle();
  expect(rig.island.alarm(), "alarm not four cycles after the divergent output");
  expect(!(rig.island.value(kStatus) & 0x8) && !rig.island.fault_status(), "rollback visible in the alarm cycle");
  rig.tick();
  expect(alarm == t + 4, "alarm cycle");
  expect(rig.bits(bit(kFaultAlarm)) && (rig.island.value(kStatus) & 0x8), "ALARM and STATUS.ROLLBACK not set at T+1");
  expect(rig.model().rollbacks().at(0).unwound.size() == 30, "thirty undo entries not unwound");
  rig.resume(300);
  expect(rig.model().replay_active(), "replay not active before the horizon");
  uint64_t first = rig.cycle();
  rig.retire();
  expect(!(rig.island.value(kStatus) & 0x8) && (rig.island.value(kStatus) & 0x10), "STATUS after the first retirement");
  expect(!(rig.island.fault_status() & bit(kFaultRecovered)), "RECOVERED set in F + 1, before its report");
  rig.retire();
  expect(rig.bits(bit(kFaultAlarm) | bit(kFaultRecovered)), "RECOVERED not set in F + 2");
  expect(rig.island.fault_irq(), "fault_irq not raised by RECOVERED");
  expect(rig.island.value(kRollbackCount) == 1, "ROLLBACK_COUNT");
  expect(rig.island.value(kLastRecovery) == first - alarm, "LAST_RECOVERY is not F - T");
  expect(!rig.island.safe_state(), "safe state after a recovered rollback");

  // reported in F + 1, so REACTION is set REACT_TIMEOUT + 2 cycles later
  while (!rig.island.safe_state() && rig.cycle() < first + 100) rig.retire();
  expect(rig.island.safe_state_cycle() == first + 1 + 50 + 2, "reaction timer did not expire at F + REACT_TIMEOUT + 3");
  expect(rig.island.fault_first() == bit(kFaultReaction), "FAULT_FIRST after the reaction timeout");

  // an acknowledge stops it
  Rig ack;
  ack.retire(40);
  ack.flip();
  ack.resume();
  ack.retire(5);
  ack.write(kFaultAck, 1);
  ack.retire(200);
  expect(!ack.island.safe_state() && !ack.island.reaction_running(), "FAULT_ACK did not stop the reaction timer");
}

void rb_limit_and_gate_wait() {
  Rig rig;
  rig.retire(20);
  rig.flip();
  rig.tick(400);
  expect(rig.model().escalations().empty(), "escalation before 400 counted cycles");
  rig.tick(2);
  expect(!rig.model().escalations().empty() && rig.model().escalations()[0].rule == 2, "no escalation past 400 cycles");
  rig.tick();
  expect(rig.bits(bit(kFaultAlarm) | bit(kFaultEscalated) | bit(kFaultRbLimit)), "RB_LIMIT and ESCALATED");
  expect(rig.island.fault_first() == (bit(kFaultEscalated) | bit(kFaultRbLimit)), "FAULT_FIRST of the rollback limit");

  // a committed response still outstanding is not counted
  Player p;
  p.retire(20);
  p.checkpoint();
  p.settle();
  p.retire(3);
  p.model.present(p.cycle, kLoad);
  p.model.hold(p.cycle + 1);
  p.model.tap(p.cycle + 1, p.step);
  p.cycle += 2;
  while (!p.model.can_commit(p.cycle) && p.cycle < 1000) p.idle();
  p.model.commit(p.cycle);
  p.flip();
  p.resume(30);
  p.model.present(p.cycle, kLoad);
  p.idle(800);
  p.model.respond(p.cycle, {7, false});
  p.model.returned(p.cycle + 1);
  Recovery::Event event;
  event.step = p.step++;
  event.device = true;
  p.model.retire(p.cycle + 2, event);
  expect(p.clean(), "gate wait counted against the rollback limit");
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.recovery_cycles + 797 == p.cycle + 2 - rollback.alarm_cycle,
         "recovery time counts other than the compare cycles of the answered access");
}

// the first instruction after the resume is a wfi, woken 600 cycles later
void rb_first_wfi_wait() {
  auto play = [](Player &p, bool report_wfi) {
    p.retire(20);
    p.checkpoint();
    p.settle();
    for (int k = 0; k < 20; k++) {
      p.model.wfi(p.cycle);
      p.idle();
    }
    p.flip();
    p.resume();
    p.idle(3);
    p.model.hold(p.cycle);
    p.model.tap(p.cycle + 1, p.step);
    p.idle(2);
    for (int k = 0; k < 600; k++) {
      if (report_wfi) p.model.wfi(p.cycle);
      p.idle();
    }
    p.retire();
    p.trap(Recovery::kInterrupt, 11);
    p.retire(5);
    p.settle();
  };
  Player p(256);
  play(p, true);
  const auto &rollback = p.model.rollbacks().at(0);
  expect(!rollback.replay, "replay set although the wfi had not retired");
  expect(p.clean(), "escalation or violation with the wfi wait left out");
  expect(rollback.recovery_cycles + 600 == rollback.first_retire_cycle - rollback.alarm_cycle,
         "recovery time counts the wfi wait");
  expect(p.model.last_recovery() == rollback.recovery_cycles, "LAST_RECOVERY is not the counted time");

  // the same wait counted
  Player q(256);
  play(q, false);
  expect(!q.model.escalations().empty() && q.model.escalations()[0].rule == 2,
         "a counted wfi wait past 400 cycles did not escalate by rule 2");

  // a wfi during replay retires at once, and its cycles count
  Player r;
  r.retire(10);
  r.checkpoint();
  r.settle();
  r.retire(30);
  r.flip();
  r.resume();
  for (int k = 0; k < 3; k++) {
    r.model.wfi(r.cycle);
    r.idle();
  }
  r.retire(40);
  r.settle();
  const auto &replayed = r.model.rollbacks().at(0);
  expect(replayed.replay, "replay not set");
  expect(replayed.recovery_cycles == replayed.first_retire_cycle - replayed.alarm_cycle,
         "a wfi during replay was left out of the recovery time");
  expect(r.clean(), "escalation or violation in replay");
}

// the access after a periodic boundary is dropped by the alarm and issued anew to a slow device
void rb_first_access_slow() {
  Player p(256);
  p.retire(256);
  p.checkpoint();
  p.model.present(p.cycle, kLoad);
  uint64_t presented = p.cycle;

  // the access's own request reuses the periodic checkpoint with a tap in the alarm cycle
  p.model.divergence(presented);
  p.model.hold(presented + 3);
  p.model.tap(presented + 4, p.step);
  p.idle(9);
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.target_step == p.step, "target is not the periodic checkpoint before the access");
  expect(rollback.alarm_cycle == presented + 4, "alarm not in the commit cycle of the access");
  expect(!rollback.record_armed, "record armed for an access that was never committed");
  expect(p.model.bus_transactions() == 0, "access committed in the cycle of the alarm");
  p.resume();
  p.idle(4);
  uint64_t again = p.cycle;
  p.model.present(again, kLoad);
  p.model.hold(again + 1);
  p.model.tap(again + 1, p.step);
  p.idle(1);
  while (!p.model.can_commit(p.cycle) && p.cycle < again + 100) p.idle();
  uint64_t committed = p.cycle;
  p.model.commit(committed);
  p.idle(600);
  p.model.respond(p.cycle, {0x77, false});
  p.idle(2);
  uint64_t returned = p.cycle;
  p.model.returned(returned);
  Recovery::Event event;
  event.step = p.step++;
  event.device = true;
  p.model.retire(returned + 1, event);
  p.cycle = returned + 2;
  p.retire(5);
  p.settle();
  expect(committed == again + 4, "new access not committed right after its compare");
  expect(p.model.bus_transactions() == 1, "access not issued exactly once");
  expect(p.clean(), "escalation or violation with a slow first access");
  expect(rollback.recovery_cycles == returned + 1 - rollback.alarm_cycle - (returned - committed),
         "recovery time does not leave out the bus wait from the commit to the response");
}

// a new access held at the gate until a response committed before the alarm has arrived
void rb_unarmed_behind_response() {
  Player p(256);
  p.retire(20);
  p.model.present(p.cycle, kLoad);
  p.model.hold(p.cycle + 1);
  p.model.tap(p.cycle + 1, p.step);
  p.cycle += 2;
  while (!p.model.can_commit(p.cycle) && p.cycle < 1000) p.idle();
  p.model.commit(p.cycle);

  // the load retires on its bus timeout and the transaction stays open
  p.idle(20);
  p.trap(Recovery::kException, 5);
  p.retire(256);
  p.checkpoint();
  p.settle();
  p.model.present(p.cycle, kStore);
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  expect(!rollback.record_armed, "record of the open load armed");
  p.resume();
  p.idle(4);
  uint64_t presented = p.cycle;
  p.model.present(presented, kStore);
  p.model.hold(presented + 1);
  p.model.tap(presented + 1, p.step);
  p.idle(1);
  p.idle(500);
  expect(!p.model.can_commit(p.cycle), "new access committed while the open load holds the bus");
  p.model.respond(p.cycle, {0, false});
  while (!p.model.can_commit(p.cycle) && p.cycle < presented + 1000) p.idle();
  p.model.commit(p.cycle);
  p.idle(3);
  p.model.respond(p.cycle, {0, false});
  p.idle(1);
  uint64_t returned = p.cycle;
  p.model.returned(returned);
  Recovery::Event event;
  event.step = p.step++;
  event.device = true;
  p.model.retire(returned + 1, event);
  p.cycle = returned + 2;
  p.retire(5);
  p.settle();
  expect(p.clean(), "escalation or violation behind the open load");
  expect(rollback.recovery_cycles == returned + 1 - rollback.alarm_cycle - (returned - presented - 4),
         "recovery time does not leave out the wait behind the open load");
}

void rb_window() {
  // during the rollback
  Rig during;
  during.retire(20);
  during.flip();
  during.tick(10);
  uint64_t second = during.flip();
  expect(during.island.safe_state_cycle() == second + 1, "second alarm during the rollback not fatal at T2 + 1");
  expect(during.bits(bit(kFaultAlarm) | bit(kFaultEscalated) | bit(kFaultRbWindow)), "RB_WINDOW bits");

  // during replay
  Rig replay;
  replay.retire(10);
  replay.checkpoint();
  replay.retire(40);
  replay.flip();
  replay.resume();
  replay.retire(10);
  expect(replay.model().replay_active(), "replay not active");
  replay.flip();
  expect(!replay.model().escalations().empty() && replay.model().escalations()[0].rule == 1, "alarm in replay");

  // after replay, before the past-horizon checkpoint is validated
  Rig after;
  after.retire(10);
  after.checkpoint();
  after.retire(40);
  after.flip();
  after.resume();
  while (after.model().replay_active()) after.retire();
  expect(after.model().pending_causes() & (1u << Recovery::kCauseHorizon), "past-horizon cause not raised");
  expect(after.model().window_open(), "window closed before the past-horizon checkpoint");
  after.island.divergence(0);
  after.model().hold(after.cycle());
  after.tick();
  after.model().tap(after.cycle(), after.step);
  after.tick(8);
  expect(after.model().checkpoint_count() == 1, "past-horizon tap validated despite the alarm");
  expect(!after.model().escalations().empty() && after.model().escalations()[0].rule == 1, "alarm after replay");

  // once that checkpoint is validated the next alarm rolls back again
  Rig closed;
  closed.retire(10);
  closed.checkpoint();
  closed.retire(40);
  closed.flip();
  closed.resume();
  while (closed.model().replay_active()) closed.retire();
  closed.checkpoint();
  expect(!closed.model().window_open(), "window open after the past-horizon checkpoint");
  closed.retire(20);
  closed.flip();
  expect(closed.model().escalations().empty() && closed.model().rollbacks().size() == 2, "second rollback refused");
}

// Storage words with two bits in error, and one that is corrected. The undo entry escalates four
// cycles after its read, nine cycles after the flush. Restore word i is read in cycle flush + 5 + i
// and escalates two cycles later, with the entries presented to the DTCM by then written back. The
// first replay entry is read at the rewind, once the restore of 58 words has ended, and escalates
// three cycles later.
void rb_storage_errors() {
  struct Case {
    const char *name;
    std::function<void(Rig &)> corrupt;
    int rule;
    std::function<uint64_t(const Recovery::RollbackResult &)> cycle;
    size_t applied_min, applied_max;
  };
  const Case cases[] = {
      {"undo", [](Rig &rig) { rig.model().flip_undo(0, 2); }, 3,
       [](const Recovery::RollbackResult &r) { return r.flush_cycle + 9; }, 0, 0},
      {"replay", [](Rig &rig) { rig.model().flip_replay(0, 2); }, 4,
       [](const Recovery::RollbackResult &r) { return r.flush_cycle + 69 + 3; }, 5, 5},
      {"buffer pc", [](Rig &rig) { rig.model().flip_buffer(true, 2); }, 6,
       [](const Recovery::RollbackResult &r) { return r.flush_cycle + 7; }, 0, 0},
      {"buffer x3", [](Rig &rig) { rig.model().flip_buffer(true, 2, 3); }, 6,
       [](const Recovery::RollbackResult &r) { return r.flush_cycle + 10; }, 2, 2},
      {"buffer mstatus", [](Rig &rig) { rig.model().flip_buffer(true, 2, 34); }, 6,
       [](const Recovery::RollbackResult &r) { return r.flush_cycle + 41; }, 5, 5},
  };
  for (const Case &c : cases) {
    Rig rig;
    rig.retire(10);
    rig.checkpoint();
    rig.retire(5, true);
    rig.event(Recovery::kRetire, 0, true, 1234);
    rig.retire(20);
    c.corrupt(rig);
    rig.flip();
    rig.resume();
    const Recovery::RollbackResult &rollback = rig.model().rollbacks().at(0);
    uint64_t expected = c.cycle(rollback);
    while (rig.cycle() < expected) {
      if (rig.island.safe_state()) problems.push_back(std::string("safe_state early for the ") + c.name + " word");
      rig.tick();
    }
    rig.tick();
    bool ok = !rig.model().escalations().empty() && rig.model().escalations()[0].rule == c.rule &&
              rig.model().escalations()[0].cycle == expected;
    ok = ok && rig.bits(bit(kFaultAlarm) | bit(kFaultEscalated) | bit(kFaultLogUncorr)) && rig.island.safe_state() &&
         rig.island.safe_state_cycle() == expected + 1;
    if (!ok) problems.push_back(std::string("uncorrectable ") + c.name + " word not in its cycle");
    if (rollback.applied_min != c.applied_min || rollback.applied_max != c.applied_max)
      problems.push_back(std::string("unwind count after the uncorrectable ") + c.name + " word");
  }

  // the older buffer is not read, so its error goes unseen
  Rig other;
  other.retire(10);
  other.checkpoint();
  other.model().flip_buffer(false, 2);
  other.retire(20);
  other.flip();
  other.resume();
  other.retire(40);
  expect(other.model().escalations().empty(), "error in the buffer that is not the target escalated");

  // a single bit is corrected and reported
  Rig single;
  single.retire(10);
  single.checkpoint();
  single.retire(5, true);
  single.model().flip_undo(2, 1);
  single.retire(5);
  single.flip();
  single.resume();
  single.retire(30);
  expect(single.model().escalations().empty() && (single.island.fault_status() & bit(kFaultLogCorr)),
         "single-bit undo error not corrected and reported");
  expect(single.island.value(kCorrCount) == 1, "CORR_COUNT after a corrected log word");

  // gate record
  Player p;
  p.retire(20);
  p.checkpoint();
  p.settle();
  p.device(kLoad, 300, false, false);
  p.model.flip_record(2);
  p.flip();
  p.resume();
  p.model.present(p.cycle, kLoad);
  expect(!p.model.escalations().empty() && p.model.escalations()[0].rule == 5 &&
             p.model.escalations()[0].cycle == Recovery::arm_cycle(p.model.rollbacks().at(0)) + 2,
         "uncorrectable record word not two cycles after the arm");
  expect(p.model.fault_status() & bit(kFaultLogUncorr), "LOG_UNCORR for the record");
}

// The replayer reads the first two entries at the rewind and in the cycle after, then one whenever
// its queue of two has room, and reports an entry's check result three cycles after its read. Behind
// a trap entry the reads go on at once, behind three input reads the fourth entry waits until the
// core consumes the first.
void rb_replay_prefetch() {
  struct Case {
    const char *name;
    bool reads_first;
    size_t bad;           // entry in log order
    int consume_at;       // cycles after the rewind, or -1
    uint64_t escalation;  // cycles after the rewind, or after the consumption when there is one
  };
  const Case cases[] = {
      {"first entry", false, 0, -1, 3},
      {"second entry", false, 1, -1, 4},
      {"behind a trap entry", false, 3, -1, 7},
      {"behind three input reads", true, 3, 10, 4},
  };
  for (const Case &c : cases) {
    Rig rig;
    rig.retire(10);
    rig.checkpoint();
    for (int i = 0; i < 4; i++) {
      bool read = c.reads_first ? i < 3 : i > 0;
      if (read)
        rig.event(Recovery::kRetire, 0, true, 100 + i);
      else
        rig.event(Recovery::kInterrupt, 7);
      rig.retire(2);
    }
    rig.retire(10);
    rig.model().flip_replay(3 - c.bad, 2);
    rig.flip();
    rig.tick(30);
    rig.model().flush(rig.cycle());
    rig.step = rig.model().rollbacks().back().target_step;
    uint64_t rewind = Recovery::arm_cycle(rig.model().rollbacks().back());
    uint64_t due = rewind + c.escalation;
    if (c.consume_at >= 0) {
      while (rig.cycle() < rewind + c.consume_at) rig.tick();
      if (!rig.model().escalations().empty())
        problems.push_back(std::string("replay entry ") + c.name + " read before the queue had room");
      due = rig.cycle() + c.escalation;
      rig.event(Recovery::kRetire, 0, true, 100);
    }
    while (rig.cycle() <= due + 1 && !rig.island.safe_state()) rig.tick();
    bool ok = !rig.model().escalations().empty() && rig.model().escalations()[0].rule == 4 &&
              rig.model().escalations()[0].cycle == due && rig.island.safe_state_cycle() == due + 1;
    if (!ok) problems.push_back(std::string("uncorrectable replay entry ") + c.name + " not in its cycle");
  }
}

void rb_record_presence() {
  // present record, one bit of its request word in error
  Player p(256);
  p.retire(10);
  p.device(kLoad, 300, false, false);
  p.model.flip_request(1);
  p.flip();
  expect(p.model.rollbacks().at(0).record_armed, "present record with a corrected request word not armed");
  p.resume();
  expect(p.reexecute(kLoad), "load issued again over a corrected request word");
  expect(p.model.bus_transactions() == 1, "load not seen exactly once on AXI");
  expect(p.model.fault_status() & bit(kFaultLogCorr), "no LOG_CORR for the present record");
  expect(p.clean(), "escalation or violation with a present record");

  // retired record, serial wrapped to its tag
  Player q(256);
  q.retire(10);
  q.device(kStore, 4);
  for (int k = 0; k < 4; k++) {
    q.retire(256);
    q.checkpoint();
    q.settle();
  }
  q.model.flip_request(1);
  q.retire(30);
  q.flip();
  expect(!q.model.rollbacks().at(0).record_armed, "retired record came back");
  expect(!(q.model.fault_status() & bit(kFaultLogCorr)), "LOG_CORR for the retired record before the arm");
  q.resume();
  expect(q.model.fault_status() & bit(kFaultLogCorr), "no LOG_CORR for the retired record");
  q.retire(30);
  expect(q.clean(), "escalation or violation with a retired record");

  // an uncorrectable request word escalates whether or not the record is present
  for (bool retired : {false, true}) {
    Player r(256);
    r.retire(10);
    r.device(kStore, 4);
    if (retired) {
      r.retire(256);
      r.checkpoint();
      r.settle();
    }
    r.model.flip_request(2);
    r.retire(5);
    r.flip();
    r.resume();
    bool ok = !r.model.escalations().empty() && r.model.escalations()[0].rule == 5 &&
              (r.model.fault_status() & bit(kFaultLogUncorr));
    expect(ok, retired ? "uncorrectable request word of a retired record" : "uncorrectable request word");
  }
}

// The record is read until it answers the re-executed load, so an error that arises while the
// matched load waits for the response of its first issue is seen then.
void rb_record_uncorr_after_commit() {
  for (int bits : {1, 2}) {
    Player p;
    p.retire(20);
    p.model.present(p.cycle, kLoad);
    p.model.hold(p.cycle + 1);
    p.model.tap(p.cycle + 1, p.step);
    p.cycle += 2;
    while (!p.model.can_commit(p.cycle) && p.cycle < 100000) p.idle();
    p.model.commit(p.cycle);
    p.idle(10);
    p.flip();
    p.resume();
    p.model.present(p.cycle, kLoad);
    p.idle(20);
    p.model.flip_request(bits);
    p.idle(5);
    if (bits == 2) {
      expect(!p.model.escalations().empty() && p.model.escalations()[0].rule == 5,
             "uncorrectable request word while the matched load waits");
      expect(p.model.fault_status() & bit(kFaultLogUncorr), "no LOG_UNCORR for the waiting load");
      expect(!(p.model.fault_status() & bit(kFaultRbMismatch)), "RB_MISMATCH for an uncorrectable record");
      continue;
    }
    expect(p.model.fault_status() & bit(kFaultLogCorr), "no LOG_CORR while the matched load waits");
    p.model.respond(p.cycle, {0x1234, false});
    p.model.returned(++p.cycle);
    Recovery::Event event;
    event.step = p.step++;
    event.device = true;
    p.model.retire(++p.cycle, event);
    p.retire(10);
    expect(p.clean() && p.model.rollback_count() == 1, "corrected request word while the load waits");
    expect(p.model.bus_transactions() == 1, "load not seen exactly once on AXI");
  }
}

// DTCM after an escalation in mid-unwind: newest first, nothing past the stop
void rb_unwind_stop() {
  const uint32_t a = 0x80010100u, b = 0x80010108u, c = 0x80010110u;
  Recovery::Dtcm before = {{a, 30}, {b, 20}, {c, 5}};

  // a double error in the middle entry stops the unwind after the one newer entry
  Player p;
  p.model.set_performed_stores(true);
  p.retire(10);
  p.checkpoint();
  p.settle();
  p.model.store(p.cycle, a, 10);
  p.retire();
  p.model.store(p.cycle, b, 20);
  p.retire();
  p.model.store(p.cycle, a, 30);
  p.retire();
  p.model.flip_undo(1, 2);
  p.flip();
  const auto &rollback = p.model.rollbacks().at(0);
  expect(rollback.unwound.size() == 3 && rollback.unwound[0].old_data == 30 && rollback.unwound[2].old_data == 10,
         "entries not unwound newest first");
  expect(rollback.applied_min == 1 && rollback.applied_max == 1, "uncorrectable entry does not stop the unwind at it");
  p.model.flush(p.cycle);
  expect(!p.model.escalations().empty() && p.model.escalations()[0].rule == 3, "rule 3 for the uncorrectable entry");
  expect(Recovery::unwind(before, rollback.unwound, 1) == before, "first entry restores the word it overwrote");
  Recovery::Dtcm all = Recovery::unwind(before, rollback.unwound, 3);
  expect(all.at(a) == 10 && all.at(b) == 20 && all.at(c) == 5, "full unwind leaves the oldest data of each word");

  // an entry that leaves its word unchanged cannot be told from one not written
  Recovery::RollbackResult open = rollback;
  open.applied_min = 0;
  open.applied_max = 3;
  std::vector<size_t> counts = Recovery::unwind_counts(open, before, before);
  expect(counts.size() == 3 && counts[0] == 0 && counts[2] == 2, "counts that fit an unchanged DTCM");
  expect(Recovery::unwind_counts(open, before, all).size() == 1, "one count fits the full unwind");

  // the cycle limit in mid-unwind leaves any count up to the entries presented before it
  Player q;
  q.model.set_performed_stores(true);
  q.retire(10);
  q.checkpoint();
  q.settle();
  for (uint32_t i = 0; i < 40; i++) {
    q.model.store(q.cycle, 0x80010000u + 8 * i, i);
    q.retire();
  }
  q.flip(0);
  uint64_t alarm = q.model.rollbacks().at(0).alarm_cycle;
  q.idle(2 - int(q.cycle - alarm));
  q.model.flush(q.cycle);
  uint64_t start = q.cycle + 5;
  q.idle(20);
  q.model.skip_counted_cycles(400);
  q.idle();
  const auto &limited = q.model.rollbacks().at(0);
  expect(!q.model.escalations().empty() && q.model.escalations()[0].rule == 2, "rule 2 after a skip of the count");
  expect(limited.applied_min == 0 && limited.applied_max == q.model.escalations()[0].cycle - start - 3,
         "limit in mid-unwind bounds the count by the entries presented");

  // stores from the retire stream are not entries when the performed stores are given
  Rig rig;
  rig.model().set_performed_stores(true);
  rig.retire(10);
  rig.checkpoint();
  rig.retire(5, true);
  expect(rig.model().undo_live() == 0, "retired store taken as an entry with the performed stores given");
}

// The unwind presents its first entry five cycles after the flush, one entry a cycle, whenever
// the flush comes after the alarm.
void rb_unwind_timing() {
  for (int halted : {1, 4, 7}) {
    for (size_t bad : {size_t(0), size_t(9)}) {
      Rig rig;
      rig.model().set_performed_stores(true);
      rig.retire(10);
      rig.checkpoint();
      for (uint32_t i = 0; i < 12; i++) {
        rig.model().store(rig.cycle(), 0x80010000u + 8 * i, i);
        rig.retire();
      }
      rig.model().flip_undo(2, 1);
      rig.model().flip_undo(bad, 2);
      uint64_t alarm = rig.flip();
      const auto &rollback = rig.model().rollbacks().at(0);
      rig.tick(int(alarm + halted - rig.cycle()));
      uint64_t flush = rig.cycle();
      rig.model().flush(flush);
      std::string label = "halted " + std::to_string(halted) + ", entry " + std::to_string(bad) + ": ";

      // the reports of the unwind show five cycles after the entry that raised them is read
      bool seen_corrected = false;
      while (rig.cycle() <= flush + 9 + bad) {
        bool corrected = rig.island.fault_status() & bit(kFaultLogCorr);
        if (corrected != (bad > 2 && rig.cycle() > flush + 11))
          problems.push_back(label + "LOG_CORR not five cycles after the corrected entry is read");
        seen_corrected |= corrected;
        if (rig.island.safe_state()) problems.push_back(label + "safe_state before the uncorrectable entry is read");
        rig.tick();
      }
      if (bad > 2 && !seen_corrected) problems.push_back(label + "no LOG_CORR for the corrected entry");
      bool ok = !rig.model().escalations().empty() && rig.model().escalations()[0].rule == 3 &&
                rig.model().escalations()[0].cycle == flush + 9 + bad;
      expect(ok, "rule 3 not four cycles after the entry is read, five cycles after the flush plus its age");
      expect(rollback.applied_min == bad && rollback.applied_max == bad, "unwind count other than the newer entries");
      uint32_t wanted = bit(kFaultAlarm) | bit(kFaultEscalated) | bit(kFaultLogUncorr) |
                        (bad > 2 ? bit(kFaultLogCorr) : 0);
      if (!rig.bits(wanted) || !rig.island.safe_state() || rig.island.safe_state_cycle() != flush + 10 + bad)
        problems.push_back(label + "fault status or safe_state not in the cycle after the escalation");
    }
  }

  // a store performed by the halted core before the flush is unwound first
  Rig late;
  late.model().set_performed_stores(true);
  late.retire(10);
  late.checkpoint();
  for (uint32_t i = 0; i < 4; i++) {
    late.model().store(late.cycle(), 0x80010000u + 8 * i, i);
    late.retire();
  }
  late.model().flip_undo(1, 2);
  late.flip();
  late.model().store(late.cycle(), 0x80010040u, 7);
  late.tick();
  uint64_t flushed = late.cycle();
  late.model().flush(flushed);
  late.tick(12);
  const auto &grown = late.model().rollbacks().at(0);
  expect(grown.unwound.size() == 5 && grown.unwound[0].address == 0x80010040u && grown.applied_max == 2,
         "store before the flush not unwound first");
  expect(!late.model().escalations().empty() && late.model().escalations()[0].cycle == flushed + 11,
         "rule 3 not moved by the store before the flush");

  // the cycle limit before the flush stops the unwind before its first entry
  Rig early;
  early.model().set_performed_stores(true);
  early.retire(10);
  early.checkpoint();
  early.model().store(early.cycle(), 0x80010000u, 1);
  early.retire();
  early.flip();
  early.model().skip_counted_cycles(400);
  early.tick(2);
  const auto &stopped = early.model().rollbacks().at(0);
  expect(!early.model().escalations().empty() && early.model().escalations()[0].rule == 2 &&
             stopped.applied_min == 0 && stopped.applied_max == 0,
         "limit before the flush leaves entries written");
}

void rb_mismatch() {
  // replay entry changed with its check bits
  Rig rig;
  rig.retire(10);
  rig.checkpoint();
  rig.retire(5);
  rig.event(Recovery::kRetire, 0, true, 99);
  rig.retire(20);
  Recovery::ReplayEntry stale;
  stale.step = 3;
  stale.kind = Recovery::kRetire;
  stale.csr = 0xC01;
  stale.value = 5;
  rig.model().replace_replay(0, stale);
  rig.flip();
  rig.resume();
  rig.retire(5);
  expect(!rig.model().escalations().empty() && rig.model().escalations()[0].rule == 7, "replay mismatch rule");
  rig.tick();
  expect(rig.bits(bit(kFaultAlarm) | bit(kFaultRecovered) | bit(kFaultEscalated) | bit(kFaultRbMismatch)),
         "RB_MISMATCH bits");

  // gate record changed with its check bits
  Player p;
  p.retire(20);
  p.checkpoint();
  p.settle();
  p.device(kLoad, 300, false, false);
  p.model.replace_record(kLoad2);
  p.flip();
  p.resume();
  p.model.present(p.cycle, kLoad);
  expect(!p.model.escalations().empty() && p.model.escalations()[0].rule == 10, "record mismatch rule");
  expect(p.model.fault_status() & bit(kFaultRbMismatch), "RB_MISMATCH for the record");

  // an unconsumed entry at the horizon
  Player q;
  q.retire(10);
  q.checkpoint();
  q.settle();
  q.trap(Recovery::kInterrupt, 7);
  q.retire(20);
  q.flip();
  q.resume();
  q.retire(25);
  expect(!q.model.escalations().empty(), "skipped interrupt did not escalate");
}

void rb_interrupted() {
  for (int when = 0; when < 4; when++) {
    Rig rig;
    rig.retire(20);
    if (when == 0) rig.tick(10);
    if (when >= 1) rig.flip();
    if (when >= 2) rig.resume(when == 3 ? 30 : 10);
    if (when == 3) rig.retire(2);
    rig.island.functional_reset(true);
    rig.tick(3);
    rig.island.functional_reset(false);
    rig.tick(3);
    bool interrupted = rig.island.fault_status() & bit(kFaultRbInterrupted);
    bool expected = when == 1 || when == 2;
    if (interrupted != expected || rig.island.safe_state() != expected)
      problems.push_back("RB_INTERRUPTED case " + std::to_string(when));
    if (expected && rig.island.fault_first() != bit(kFaultRbInterrupted))
      problems.push_back("FAULT_FIRST of an interrupted rollback");
    if (expected) {
      rig.island.apb_write(kFaultStatus, bit(kFaultRbInterrupted));
      rig.tick(2);
      expect(!(rig.island.fault_status() & bit(kFaultRbInterrupted)) && rig.island.safe_state(),
             "RB_INTERRUPTED not cleared by software, or safe_state left");
    }
  }

  // a power-on reset clears everything
  Rig rig;
  rig.retire(20);
  rig.flip();
  rig.tick(10);
  rig.island.power_on_reset();
  rig.tick();
  rig.island.functional_reset(false);
  rig.tick(2);
  expect(!rig.island.fault_status() && !rig.island.safe_state() && !rig.island.value(kRollbackCount),
         "power-on reset during a rollback left a fault");
}

// Reports from the functional domain are ignored from the quiesce cycle on, while RB_INTERRUPTED
// still takes an alarm in that cycle as open and a first retirement in it as complete.
void rb_quiesce() {
  auto reset = [](Rig &rig) {
    rig.island.functional_reset(true);
    rig.tick(3);
    rig.island.functional_reset(false);
    rig.tick(3);
  };

  // alarm in the quiesce cycle, and one cycle earlier
  for (int before = 0; before < 2; before++) {
    Rig rig;
    rig.retire(20);
    rig.island.divergence(0);
    rig.tick(4 + before);
    expect(rig.island.alarm() == !before, "alarm cycle of the quiesce case");
    rig.island.quiesce();
    rig.tick();
    reset(rig);
    uint32_t alarm = before ? bit(kFaultAlarm) : 0;
    expect(rig.bits(alarm | bit(kFaultRbInterrupted)) && rig.island.safe_state(),
           "FAULT_STATUS after an alarm next to the quiesce cycle");
    expect(rig.island.value(kAlarmCount) == (before ? 1u : 0u), "ALARM_COUNT after an alarm next to the quiesce cycle");
    expect(rig.island.fault_first() == bit(kFaultRbInterrupted), "FAULT_FIRST after an alarm in the quiesce cycle");
  }

  // first retirement in the quiesce cycle, its RECOVERED report falls into the reset
  Rig complete;
  complete.retire(20);
  complete.flip();
  complete.resume(30);
  complete.island.quiesce();
  complete.retire();
  reset(complete);
  expect(complete.bits(bit(kFaultAlarm)) && !complete.island.safe_state(),
         "FAULT_STATUS after a rollback completed in the quiesce cycle");

  // first retirement just ahead of the quiesce cycle, its RECOVERED report is ignored
  Rig recovered;
  recovered.retire(20);
  recovered.flip();
  recovered.resume(30);
  recovered.retire();
  recovered.island.quiesce();
  recovered.tick();
  reset(recovered);
  expect(recovered.bits(bit(kFaultAlarm)) && !recovered.island.reaction_running(),
         "RECOVERED reported in the quiesce cycle set its bit or started the reaction timer");
  expect(!recovered.island.value(kRollbackCount) && !recovered.island.value(kLastRecovery),
         "ROLLBACK_COUNT or LAST_RECOVERY loaded by a report in the quiesce cycle");

  // a power-on source still reports in the quiesce cycle, and a functional one after the release
  Rig sources;
  sources.island.quiesce();
  sources.island.report(kFaultBusTimeout);
  sources.island.bus_error_address(0x50002000u);
  sources.island.ecc_report(0x80010108u, kFaultTcmCorr);
  sources.island.apb_write(kSafeReq, kSafeReqKey);
  sources.tick();
  sources.island.quiesce();
  sources.tick();
  reset(sources);
  expect(sources.bits(bit(kFaultSafeReq)), "SAFE_REQ lost or a functional report kept in the quiesce cycle");
  expect(!sources.island.value(kBusErrAddr) && !sources.island.value(kEccAddr) && !sources.island.value(kCorrCount),
         "report address or CORR_COUNT loaded by a report in the quiesce cycle");
  sources.island.report(kFaultBusTimeout);
  sources.island.bus_error_address(0x50002000u);
  sources.tick();
  expect(sources.bits(bit(kFaultSafeReq) | bit(kFaultBusTimeout)) && sources.island.value(kBusErrAddr) == 0x50002000u,
         "BUS_TIMEOUT or BUS_ERR_ADDR after the release");
}

void ckpt_counters() {
  Rig rig;
  rig.retire(10);
  rig.model().hold(rig.cycle());
  rig.tick();
  rig.model().hold(rig.cycle());
  rig.tick();
  uint64_t b = rig.cycle();
  rig.model().tap(b, rig.step);
  while (rig.cycle() < b + 4) {
    expect(rig.island.value(kCkptCount) == 0, "CKPT_COUNT before b + 4");
    rig.tick();
  }
  rig.tick();
  expect(rig.island.value(kCkptCount) == 1 && rig.island.value(kCkptHold) == 2, "CKPT_COUNT and CKPT_HOLD at b + 5");

  // an alarm in b + 4 leaves the tap invalid
  Rig late;
  late.retire(10);
  late.model().tap(late.cycle(), late.step);
  late.island.divergence(0);
  late.tick(8);
  expect(late.island.value(kCkptCount) == 0 && late.model().rollbacks().at(0).target_step == 0,
         "tap validated despite an alarm in b + 4");

  // serial numbers wrap after 256 taps and a stale record is never armed
  Player p(256);
  p.model = Recovery(256, true, 8);
  p.retire(10);
  p.device(kStore, 4);
  for (int k = 0; k < 256; k++) {
    p.retire(256);
    p.checkpoint();
    p.settle();
  }
  p.retire(10);
  p.flip();
  expect(!p.model.rollbacks().at(0).record_armed, "record armed after the serial wrapped");

  // a device access waiting for its validation beyond its compare counts as held
  Player q;
  q.retire(10);
  q.model.present(q.cycle, kLoad);
  q.model.hold(q.cycle + 1);
  q.model.hold(q.cycle + 2);
  q.model.tap(q.cycle + 3, q.step);
  q.idle(10);
  expect(q.model.hold_cycles() == 2 + 3, "CKPT_HOLD with a device access waiting for validation");
}

void fault_sources() {
  expect(class_mask(kClassFatal) == 0x7E7F0u, "fatal class mask of the nineteen sources");
  expect(class_mask(kClassCorrected) == 0x1803u, "corrected class mask");
  expect(std::string(fault_name(kFaultRbMismatch)) == "RB_MISMATCH", "name of bit 18");
  BuildConfig build;
  Island island(build);
  island.report(kFaultRbWindow);
  island.tick();
  expect(island.value(kFaultStatus) == bit(kFaultRbWindow) && island.value(kFaultFirst) == bit(kFaultRbWindow),
         "bit 16 in FAULT_STATUS and FAULT_FIRST");
  island.apb_write(kFaultStatus, kFaultMask);
  island.tick();
  expect(island.value(kFaultStatus) == 0 && island.safe_state(), "bit 16 not cleared by W1C");
}

// fault collection of the current build

void alarm_fatal_timing() {
  BuildConfig build;
  Island island(build);
  island.set_init_done(true);
  island.apb_write(kErrpinPeriod, 3);
  island.tick();
  island.apb_write(kCtrl, 1);
  for (int i = 0; i < 20; i++) island.tick();
  uint64_t t = island.cycle();
  island.divergence();
  for (int i = 0; i < 4; i++) {
    island.tick();
    expect(!island.safe_state() && island.alarm() == (i == 3), "alarm before t+4");
  }
  expect(island.alarm() && island.cycle() == t + 4, "alarm not at t+4");
  island.tick();
  expect(island.safe_state() && island.safe_state_cycle() == t + 5, "safe_state not at t+5");
  expect(island.fault_status() == ((1u << kFaultAlarm) | (1u << kFaultAlarmFatal)), "FAULT_STATUS after alarm");
  expect(island.fault_first() == (1u << kFaultAlarmFatal), "FAULT_FIRST after alarm");
  expect(island.value(kAlarmCount) == 1, "ALARM_COUNT");
  island.tick();
  for (int i = 0; i < 10; i++, island.tick()) expect(!island.err_pin(), "err_pin not low in safe state");
}

void watchdog_window() {
  BuildConfig build;
  Island island(build);
  island.set_init_done(true);
  island.apb_write(kWdgMin, 10);
  island.tick();
  island.apb_write(kWdgMax, 50);
  island.tick();
  island.apb_write(kWdgCtrl, 1);
  island.tick();
  for (int i = 0; i < 200; i++) island.tick();
  expect(!island.safe_state(), "watchdog ran without RUN");
  island.apb_write(kCtrl, 1);
  uint64_t s = island.cycle() + 1;
  island.tick();
  while (island.cycle() < s + 19) island.tick();
  island.apb_write(kWdgKick, kKickKey);  // w + 1 - s = 20
  s = island.cycle() + 1;
  island.tick();
  while (!island.safe_state() && island.cycle() < s + 100) island.tick();
  expect(island.safe_state_cycle() == s + 50 + 1, "timeout not at s + WDG_MAX with safe_state one cycle later");
  island.tick();
  expect(island.fault_status() == (1u << kFaultWatchdog), "WATCHDOG bit one cycle after safe_state");
}

void fault_clear_race() {
  BuildConfig build;
  Island island(build);
  island.report(kFaultBusTimeout);
  island.apb_write(kFaultStatus, 1u << kFaultBusTimeout);
  island.tick();
  expect(island.fault_status() & (1u << kFaultBusTimeout), "clear beat a new fault of the same source");
  island.apb_write(kFaultStatus, 1u << kFaultBusTimeout);
  island.tick();
  expect(!(island.fault_status() & (1u << kFaultBusTimeout)), "W1C did not clear");
}

void register_lock() {
  BuildConfig build;
  Island island(build);
  auto write = [&](uint32_t offset, uint32_t data) {
    bool ok = island.apb_write(offset, data);
    island.tick();
    return ok;
  };
  write(kLock, kLockKey1);
  write(kScrubInterval, 5);
  write(kLock, kLockKey2);
  expect(island.value(kLock) == 0, "lock set by a broken sequence");
  write(kLock, kLockKey1);
  write(kLock, kLockKey2);
  expect(island.value(kLock) == 1, "lock not set");
  expect(!write(kDebugAddr, 0x80001000u) && island.value(kDebugAddr) == 0x80000800u, "locked register written");
  expect(write(kScrubInterval, 9) && island.value(kScrubInterval) == 9, "unlocked register refused");
}


// triple-core mode

// The island in triple-core mode: MODE.TRIPLE, a functional reset, then RUN. Every main core event in
// cycle c is mirrored on the checker's retire port in c+2 and on the third core's in c+4.
struct Trio {
  Island island;
  uint64_t step = 0;

  static BuildConfig build() {
    BuildConfig config;
    config.recovery_built = true;
    return config;
  }

  Trio() : island(build()) {
    island.set_init_done(true);
    island.set_selftest_busy(false);
    write(kMode, 2);
    island.functional_reset(true);
    tick(3);
    island.functional_reset(false);
    tick();
    write(kFaultIrqEn, 2);
    write(kReactTimeout, 500);
    write(kCtrl, 1);
  }

  Recovery &model() { return *island.recovery(); }
  uint64_t cycle() const { return island.cycle(); }
  void tick(int count = 1) {
    for (int i = 0; i < count; i++) island.tick();
  }
  void write(uint32_t offset, uint32_t data) {
    island.apb_write(offset, data);
    tick();
  }
  void retire(int count = 1) {
    for (int i = 0; i < count; i++) {
      Recovery::Event event;
      event.step = step;
      model().core_retire(kMinorityChecker, cycle() + 2, step);
      model().core_retire(kMinorityThird, cycle() + 4, step);
      step++;
      model().retire(cycle(), event);
      tick();
    }
  }
  void checkpoint() {
    model().hold(cycle());
    tick();
    model().tap(cycle(), step);
    tick(6);
  }
  // a main core output diverges in this cycle, and the third core's output of the same program cycle,
  // four cycles later, gets the vote given
  uint64_t diverge(const Recovery::Vote &vote) {
    uint64_t t = cycle();
    model().vote(t + 4, vote);
    island.divergence(0);
    return t;
  }
  // the flush in T+2, the resume, and the first retirement at the recovery point
  uint64_t recover(uint64_t alarm, int halted = 80) {
    while (cycle() < alarm + 2) tick();
    model().flush(cycle());
    tick(halted);
    const Recovery::RollbackResult &recovery = model().rollbacks().back();
    step = recovery.forward ? recovery.point_step : recovery.target_step;
    uint64_t first = cycle();
    retire();
    return first;
  }
  uint32_t status() const { return island.fault_status(); }
};

const Recovery::Vote kThirdWithChecker{false, true, false};
const Recovery::Vote kThirdWithMain{true, false, false};

void tri_registers() {
  BuildConfig build;
  Island island(build);
  island.set_init_done(true);
  island.tick();
  expect(island.value(kBuild) == 0xF && island.value(kForwardStatus) == 3, "BUILD and FORWARD_STATUS reset values");
  expect(!island.apb_write(kMode, 3), "MODE write with SPLIT and TRIPLE accepted");
  island.tick();
  expect(island.value(kMode) == 0, "refused MODE write changed MODE");
  expect(island.apb_write(kMode, 2), "MODE.TRIPLE refused");
  island.tick();
  expect(island.value(kMode) == 2 && !(island.value(kStatus) & 0x100), "MODE.TRIPLE in effect before a reset");

  // taken in every cycle of the functional reset, not from a write that takes effect in its last cycle
  island.functional_reset(true);
  island.tick();
  island.tick();
  island.apb_write(kMode, 0);
  island.functional_reset(false);
  island.tick();
  expect(island.triple() && (island.value(kStatus) & 0x100), "STATUS.TRIPLE after the functional reset");
  expect(island.value(kMode) == 0, "MODE write in the last reset cycle lost");
  expect(!island.apb_write(kMode, 1), "MODE.SPLIT accepted while triple-core mode is in effect");
  island.tick();
  expect(island.value(kMode) == 0, "refused MODE.SPLIT write changed MODE");
  island.functional_reset(true);
  island.tick();
  island.functional_reset(false);
  island.tick();
  expect(!island.triple(), "lockstep mode not back after the next functional reset");
  island.apb_write(kMode, 2);
  island.tick();
  island.apb_write(kCtrl, 1);
  island.tick();
  expect(!island.apb_write(kMode, 0), "MODE written while RUN is set");
  island.power_on_reset();
  island.tick();
  expect(island.value(kMode) == 0 && !island.triple() && island.value(kForwardStatus) == 3,
         "power-on reset does not return to lockstep mode");

  // builds without triple-core mode
  BuildConfig none;
  none.triple = false;
  Island plain(none);
  plain.apb_write(kMode, 2);
  plain.tick();
  expect(plain.value(kBuild) == 0x7 && plain.value(kMode) == 0, "MODE.TRIPLE not read-only zero without the mode");
  BuildConfig without;
  without.rollback = false;
  Island fatal(without);
  expect(fatal.value(kBuild) == 0x5, "BUILD without the rollback path leaves TRIPLE set");
  uint32_t data = 0;
  expect(fatal.apb_read(kForwardCountThird, data) && data == 0 && !fatal.apb_write(kForwardStatus, 0),
         "forward registers not read-only in every build");
  expect(!fatal.apb_read(0x09C, data), "offset 0x09C answers");
}

void tri_forward_main() {
  Trio trio;
  trio.retire(40);
  trio.checkpoint();
  trio.retire(30);
  uint64_t s = trio.step;
  uint64_t t = trio.diverge(kThirdWithChecker);
  trio.retire(4);
  uint64_t alarm = t + 4;
  expect(trio.cycle() == alarm && trio.island.alarm(), "main/checker alarm four cycles after the divergence");
  expect(!(trio.island.value(kStatus) & 0x208), "recovery visible in the alarm cycle");
  trio.tick();
  expect(trio.status() == bit(kFaultAlarm) && (trio.island.value(kStatus) & 0x208) == 0x200,
         "ALARM and STATUS.FORWARD, not ROLLBACK, in T + 1");
  trio.tick(2);
  const Recovery::RollbackResult &recovery = trio.model().rollbacks().back();
  expect(recovery.forward && recovery.minority == kMinorityMain, "main core not outvoted in T + 2");
  expect(recovery.point_step == s + 1, "recovery point is not the state after the third core's event of T - 4");
  uint64_t first = trio.recover(alarm);
  const Recovery::RollbackResult &done = trio.model().rollbacks().back();
  uint64_t restore = Recovery::unwind_start(done);
  expect(restore == done.flush_cycle + 5, "S is flush + 5");
  expect(Recovery::arm_cycle(done) == restore + 66, "A is S + 66 for a short unwind");
  expect(Recovery::arm_cycle(done) + 3 == done.flush_cycle + 74, "R is not T + 76 with the flush in T + 2");
  expect(trio.model().newest_step() == s + 1 && trio.model().checkpoint_count() == 1,
         "P not the newest checkpoint, or counted in CKPT_COUNT");
  expect(!(trio.island.value(kStatus) & 0x208), "STATUS.FORWARD set in F + 1");
  expect(!(trio.status() & bit(kFaultForward)), "FORWARD set before F + 2");
  trio.retire();
  expect(trio.status() == (bit(kFaultAlarm) | bit(kFaultForward)), "FORWARD not set in F + 2, or RECOVERED set");
  expect(trio.island.value(kForwardStatus) == 0 && trio.island.value(kForwardCountMain) == 1,
         "MINORITY and FORWARD_COUNT_MAIN in F + 2");
  expect(trio.island.value(kRollbackCount) == 0 && trio.island.value(kLastRecovery) == first - alarm,
         "ROLLBACK_COUNT or LAST_RECOVERY after a forward recovery");
  expect(trio.island.fault_irq() && trio.island.reaction_running(), "FORWARD raises no fault interrupt or reaction timer");

  // the recovery point does not close the window, a checkpoint tapped after the resume does
  expect(trio.model().window_open(), "window closed by the recovery point");
  trio.model().hold(trio.cycle());
  trio.tick();
  trio.model().tap(trio.cycle(), trio.model().newest_step());
  trio.tick(6);
  expect(trio.model().window_open(), "window closed by the past-horizon reuse of the recovery point");
  trio.retire(20);
  trio.checkpoint();
  expect(!trio.model().window_open() && trio.model().checkpoint_count() == 2, "window open after a new checkpoint");
  expect(trio.model().violations().empty() && trio.model().escalations().empty(), "model rule broken");
}

void tri_forward_checker_and_third() {
  Trio checker;
  checker.retire(50);
  uint64_t t = checker.diverge(kThirdWithMain);
  checker.retire(4);
  checker.recover(t + 4);
  checker.retire(2);
  expect(checker.island.value(kForwardStatus) == 1 && checker.island.value(kForwardCountCheck) == 1,
         "checker not the minority");

  // third-core alarm two cycles after the third core drives its output, the checker as donor
  Trio third;
  third.retire(50);
  uint64_t s = third.step;
  uint64_t driven = third.cycle() + 4;
  third.retire(4);
  third.island.third_divergence(0);
  third.retire(2);
  uint64_t alarm = driven + 2;
  expect(third.cycle() == alarm, "cycle count");
  third.tick();
  expect(third.status() == bit(kFaultAlarmThird) && (third.island.value(kStatus) & 0x200),
         "ALARM_THIRD and STATUS.FORWARD not set in T + 1");
  third.tick(2);
  const Recovery::RollbackResult &recovery = third.model().rollbacks().back();
  expect(recovery.forward && recovery.minority == kMinorityThird && recovery.third_alarm, "third core not the minority");
  // the checker shows the main core's event of T - 2, the last of the stream before the alarm
  expect(recovery.point_step == s + 5, "recovery point is not the checker's state in T");
  third.recover(alarm);
  third.retire(2);
  expect(third.island.value(kForwardStatus) == 2 && third.island.value(kForwardCountThird) == 1 &&
             third.island.value(kAlarmCount) == 1,
         "third core not counted as the minority");

  // a main/checker alarm in T + 1 after a third-core alarm falls back without escalating
  Trio late;
  late.retire(30);
  late.checkpoint();
  late.retire(20);
  late.island.third_divergence(0);
  late.retire(2);
  uint64_t third_alarm = late.cycle();
  late.island.divergence(3);
  late.tick(3);
  const Recovery::RollbackResult &fell = late.model().rollbacks().back();
  expect(!fell.forward && fell.fallback == kFallbackNoMajority && fell.fallback_cycle == third_alarm + 1,
         "main/checker alarm in T + 1 does not fall back by reason 1");
  expect(late.model().escalations().empty(), "main/checker alarm of the decision escalated");
  expect((late.island.value(kStatus) & 0x208) == 0x8 && late.island.value(kForwardStatus) == 0x13,
         "STATUS.ROLLBACK and FALLBACK after the fallback");
}

// each fallback: its reason, its cycle and the rollback that follows
void tri_fallbacks() {
  struct Case {
    Recovery::Vote vote;
    int reason;
  };
  for (Case item : {Case{{false, false, false}, kFallbackNoMajority}, Case{{true, true, false}, kFallbackNoMajority},
                    Case{{false, false, true}, kFallbackSplit}}) {
    Trio trio;
    trio.retire(30);
    trio.checkpoint();
    trio.retire(20);
    uint64_t t = trio.diverge(item.vote);
    trio.retire(4);
    uint64_t alarm = t + 4;
    trio.tick(2);
    expect(trio.island.value(kStatus) & 0x200, "STATUS.FORWARD not set during the decision");
    trio.tick();
    expect((trio.island.value(kStatus) & 0x208) == 0x8, "STATUS.ROLLBACK not set in d + 1");
    expect(trio.island.value(kForwardStatus) == 3, "FALLBACK loaded before d + 2");
    trio.tick();
    expect(trio.island.value(kForwardStatus) == (3u | uint32_t(item.reason) << 4), "FALLBACK not loaded in d + 2");
    const Recovery::RollbackResult &rollback = trio.model().rollbacks().back();
    expect(!rollback.forward && rollback.alarm_cycle == alarm && rollback.fallback_cycle == alarm + 2,
           "fallback not in T + 2, or the rollback lost its alarm cycle");
    trio.recover(alarm);
    trio.retire(2);
    expect(trio.status() == (bit(kFaultAlarm) | bit(kFaultRecovered)) && trio.island.value(kRollbackCount) == 1,
           "RECOVERED and ROLLBACK_COUNT after the fallback");
    expect(trio.island.value(kForwardCountMain) + trio.island.value(kForwardCountCheck) == 0, "forward counted");
  }

  // both alarms in one cycle: a plain rollback from T, STATUS.FORWARD never set, two alarm reports
  Trio both;
  both.retire(30);
  both.checkpoint();
  both.retire(20);
  uint64_t t = both.cycle();
  both.retire(2);
  both.island.third_divergence(0);
  both.island.divergence(2);
  both.retire(2);
  uint64_t alarm = t + 4;
  expect(both.cycle() == alarm, "cycle count");
  both.tick();
  expect(both.status() == (bit(kFaultAlarm) | bit(kFaultAlarmThird)) && (both.island.value(kStatus) & 0x208) == 0x8,
         "both alarms in T + 1");
  both.tick();
  expect(both.island.value(kAlarmCount) == 2 && both.island.value(kForwardStatus) == 0x23,
         "ALARM_COUNT two and FALLBACK 2 in T + 2");

  // signature check failure in S + 64, and the rollback restarted from S + 65
  Trio signature;
  signature.retire(30);
  signature.checkpoint();
  signature.retire(20);
  t = signature.diverge(kThirdWithChecker);
  signature.retire(4);
  alarm = t + 4;
  signature.tick(2);
  signature.model().signature_mismatch();
  signature.model().flush(signature.cycle());
  uint64_t restore = signature.cycle() + 5;
  while (signature.cycle() < restore + 64) signature.tick();
  expect(signature.island.value(kStatus) & 0x200, "STATUS.FORWARD clear before the signature check");
  signature.tick(2);
  expect((signature.island.value(kStatus) & 0x208) == 0x8, "STATUS.ROLLBACK not set in S + 65");
  signature.tick();
  expect(signature.island.value(kForwardStatus) == 0x43, "FALLBACK 4 not loaded in S + 66");
  const Recovery::RollbackResult &rollback = signature.model().rollbacks().back();
  expect(rollback.restart == restore + 65 && Recovery::unwind_start(rollback) == restore + 65,
         "rollback unwind does not start in S + 65");
  expect(rollback.forward_entries == rollback.unwound.size(), "entries unwound without stores");
  expect(Recovery::arm_cycle(rollback) == restore + 65 + 66, "rollback arm after the signature failure");
  expect(rollback.target_step == 30, "rollback after the signature failure not to the latched target");
}

// The undo position of P from the append cycles: entries up to C-1, one in C when the main core
// retired in C-1, one in C+1 when the donor shows its event. An outvoted main core falls back when
// either conditional entry is counted.
void tri_undo_position() {
  struct Case {
    bool at_c, main_before, at_c1, shown;
    const Recovery::Vote *vote;
    size_t kept;      // entries at C and C+1 counted in P's position
    int fallback;
  };
  const Case cases[] = {
      {true, true, false, true, &kThirdWithMain, 1, 0},
      {true, false, false, false, &kThirdWithMain, 0, 0},
      {false, false, true, true, &kThirdWithMain, 1, 0},
      {false, false, true, false, &kThirdWithMain, 0, 0},
      {true, true, true, true, &kThirdWithMain, 2, 0},
      {true, true, false, true, &kThirdWithChecker, 0, kFallbackDtcmWrite},
      {false, false, true, true, &kThirdWithChecker, 0, kFallbackDtcmWrite},
      {true, false, false, false, &kThirdWithChecker, 0, 0},
  };
  for (const Case &item : cases) {
    Trio trio;
    trio.model().set_performed_stores(true);
    trio.retire(30);
    trio.checkpoint();
    trio.retire(5);

    // C is the divergent cycle; the events and appends around it are placed by hand
    uint64_t c = trio.cycle() + 4;
    size_t before = trio.model().undo_appended();
    while (trio.cycle() < c + 4) {
      uint64_t now = trio.cycle();
      if (now == c - 2 || (now == c && item.at_c) || (now == c + 1 && item.at_c1) || now == c + 2 || now == c + 3)
        trio.model().store(now, 0x100 + uint32_t(now), now);
      bool main_event = now < c - 1 || (now == c - 1 && item.main_before) || (now == c && item.shown) || now > c;
      if (now == c) {
        trio.model().vote(c + 4, *item.vote);
        trio.island.divergence(0);
      }
      if (main_event) {
        trio.retire();
      } else {
        trio.tick();
      }
    }
    trio.tick(3);
    const Recovery::RollbackResult &recovery = trio.model().rollbacks().back();
    size_t fixed = before + 1;  // the entry of C-2
    if (item.fallback) {
      expect(!recovery.forward && recovery.fallback == item.fallback, "DTCM test did not fall back");
      continue;
    }
    expect(recovery.forward, "no forward recovery");
    expect(recovery.point_undo == fixed + item.kept, "undo position of P");
    trio.model().flush(trio.cycle());
    trio.tick(8);
    expect(trio.model().rollbacks().back().unwound.size() + fixed + item.kept ==
               before + 1 + (item.at_c ? 1 : 0) + (item.at_c1 ? 1 : 0) + 2,
           "entries past P not all unwound");
  }
}

void tri_alarm_reports() {
  // a third-core alarm in T + 1 of a main/checker alarm belongs to the vote and is not reported
  Trio trio;
  trio.retire(40);
  uint64_t t = trio.diverge(kThirdWithChecker);
  trio.retire(3);
  trio.island.third_divergence(0);
  trio.retire(1);
  trio.tick(4);
  expect(!(trio.status() & bit(kFaultAlarmThird)) && trio.island.value(kAlarmCount) == 1,
         "third-core alarm of the vote reported");
  expect(trio.model().rollbacks().back().forward && trio.model().rollbacks().back().alarm_cycle == t + 4,
         "vote alarm changed the recovery");

  // an alarm of either kind inside the window after a forward recovery escalates by rule 1
  for (bool third : {false, true}) {
    Trio window;
    window.retire(40);
    uint64_t start = window.diverge(kThirdWithChecker);
    window.retire(4);
    window.recover(start + 4);
    window.retire(30);
    expect(window.model().window_open(), "window closed without a checkpoint after the resume");
    if (third)
      window.island.third_divergence(0);
    else
      window.island.divergence(0);
    window.retire(6);
    expect(!window.model().escalations().empty() && window.model().escalations()[0].rule == 1,
           "second alarm in the window not escalated by rule 1");
    expect(window.island.safe_state() && (window.status() & bit(kFaultRbWindow)) &&
               (!third || (window.status() & bit(kFaultAlarmThird))),
           "RB_WINDOW, or ALARM_THIRD of the escalating alarm");
  }

  // a functional reset during a forward recovery is recorded
  Trio reset;
  reset.retire(40);
  reset.diverge(kThirdWithChecker);
  reset.retire(4);
  reset.tick(10);
  reset.island.functional_reset(true);
  reset.tick();
  expect(reset.status() & bit(kFaultRbInterrupted), "RB_INTERRUPTED after a reset in a forward recovery");
  reset.island.functional_reset(false);
  reset.tick();
  expect(reset.island.triple(), "mode lost by the functional reset");
}

// P at the step of the newest checkpoint reuses it: nothing copied, its undo position, the record armed
void tri_reused_point() {
  Trio trio;
  trio.retire(40);
  trio.checkpoint();
  uint64_t t = trio.diverge(kThirdWithChecker);
  trio.tick(7);
  const Recovery::RollbackResult &recovery = trio.model().rollbacks().back();
  expect(recovery.forward && recovery.point_reused && recovery.point_step == 40, "newest checkpoint not reused");
  uint32_t serial = trio.model().newest_serial();
  trio.recover(t + 4);
  expect(trio.model().newest_serial() == serial && trio.model().checkpoint_count() == 1, "reused point copied");
}

// uncorrectable words read by the forward restore escalate at the read's check cycle
void tri_forward_storage() {
  Trio buffer;
  buffer.retire(40);
  buffer.checkpoint();
  buffer.retire(10);
  uint64_t t = buffer.diverge(kThirdWithChecker);
  buffer.retire(4);
  buffer.tick(3);
  buffer.model().flip_buffer(false, 2, 7);
  buffer.model().flush(buffer.cycle());
  uint64_t restore = buffer.cycle() + 5;
  buffer.tick(90);
  expect(!buffer.model().escalations().empty() && buffer.model().escalations()[0].rule == 6 &&
             buffer.model().escalations()[0].cycle == restore + 7 + 2,
         "uncorrectable word of P not escalated by rule 6 two cycles after its read");
  (void)t;

  Trio entry;
  entry.model().set_performed_stores(true);
  entry.retire(40);
  entry.checkpoint();
  entry.retire(10);
  t = entry.diverge(kThirdWithChecker);
  entry.retire(3);
  entry.model().store(entry.cycle(), 0x40, 1);
  entry.retire(1);
  entry.tick(2);
  entry.model().flip_undo(0, 2);
  entry.model().flush(entry.cycle());
  restore = entry.cycle() + 5;
  entry.tick(90);
  expect(!entry.model().escalations().empty() && entry.model().escalations()[0].rule == 3 &&
             entry.model().escalations()[0].cycle == restore + 4,
         "uncorrectable undo entry past P not escalated by rule 3");
}

}  // namespace

int main() {
  const std::vector<std::pair<const char *, std::function<void()>>> tests = {
      {"rb_record_irq_holdoff", rb_record_irq_holdoff},
      {"rb_error_then_store", rb_error_then_store},
      {"rb_stale_record", rb_stale_record},
      {"rb_mcycle_inhibit", rb_mcycle_inhibit},
      {"rb_undo_after_boundary", rb_undo_after_boundary},
      {"rb_replay_position", rb_replay_position},
      {"rb_stream_stop", rb_stream_stop},
      {"rb_untagged_record", rb_untagged_record},
      {"rb_replay_high_water", rb_replay_high_water},
      {"ckpt_freeze_wfi", ckpt_freeze_wfi},
      {"ckpt_request_while_tapped", ckpt_request_while_tapped},
      {"gate_irq_during_access", gate_irq_during_access},
      {"rb_second_alarm", rb_second_alarm},
      {"rb_replay_missed", rb_replay_missed},
      {"rb_recovered_timing", rb_recovered_timing},
      {"rb_limit_and_gate_wait", rb_limit_and_gate_wait},
      {"rb_first_wfi_wait", rb_first_wfi_wait},
      {"rb_first_access_slow", rb_first_access_slow},
      {"rb_unarmed_behind_response", rb_unarmed_behind_response},
      {"rb_window", rb_window},
      {"rb_storage_errors", rb_storage_errors},
      {"rb_replay_prefetch", rb_replay_prefetch},
      {"rb_record_presence", rb_record_presence},
      {"rb_record_uncorr_after_commit", rb_record_uncorr_after_commit},
      {"rb_unwind_stop", rb_unwind_stop},
      {"rb_unwind_timing", rb_unwind_timing},
      {"rb_mismatch", rb_mismatch},
      {"rb_interrupted", rb_interrupted},
      {"rb_quiesce", rb_quiesce},
      {"ckpt_counters", ckpt_counters},
      {"fault_sources", fault_sources},
      {"alarm_fatal_timing", alarm_fatal_timing},
      {"watchdog_window", watchdog_window},
      {"fault_clear_race", fault_clear_race},
      {"register_lock", register_lock},
      {"tri_registers", tri_registers},
      {"tri_forward_main", tri_forward_main},
      {"tri_forward_checker_and_third", tri_forward_checker_and_third},
      {"tri_fallbacks", tri_fallbacks},
      {"tri_undo_position", tri_undo_position},
      {"tri_alarm_reports", tri_alarm_reports},
      {"tri_reused_point", tri_reused_point},
      {"tri_forward_storage", tri_forward_storage},
  };
  int passed = 0, failed = 0;
  for (const auto &test : tests) {
    problems.clear();
    test.second();
    if (problems.empty()) {
      printf("PASS tlm_%s\n", test.first);
      passed++;
    } else {
      printf("FAIL tlm_%s: %s\n", test.first, problems[0].c_str());
      for (size_t i = 1; i < problems.size(); i++) printf("  also: %s\n", problems[i].c_str());
      failed++;
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
