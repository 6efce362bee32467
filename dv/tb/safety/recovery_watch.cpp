#include "recovery_watch.h"

#include <cstring>

using namespace cw_tlm;

namespace {

std::string vpi_text(vpiHandle handle, int property) {
  const char *value = vpi_get_str(property, handle);
  return value ? value : "";
}

}  // namespace

// storage outside the cores

void DesignState::walk(vpiHandle module) {
  if (vpi_text(module, vpiDefName) == "cw_core") return;
  std::string def = vpi_text(module, vpiDefName);
  if (def.size() > 4 && def.compare(def.size() - 4, 4, "_chk") == 0) return;
  for (int kind : {vpiMemory, vpiReg}) {
    vpiHandle it = vpi_iterate(kind, module);
    while (it) {
      vpiHandle item = vpi_scan(it);
      if (!item) break;
      std::string full = vpi_text(item, vpiFullName);
      if (full.empty() || seen_[full]) continue;
      seen_[full] = true;
      int type = vpi_get(vpiType, item);
      if (type == vpiMemory || type == vpiRegArray) {
        vpiHandle elements = vpi_iterate(vpiReg, item);
        if (!elements) elements = vpi_iterate(vpiMemoryWord, item);
        std::vector<vpiHandle> found;
        while (elements) {
          vpiHandle word = vpi_scan(elements);
          if (!word) break;
          found.push_back(word);
        }
        for (size_t row = 0; row < found.size(); row++)
          words.push_back({found[row], full, vpi_get(vpiSize, found[row]), int(found.size()), row});
        continue;
      }
      int width = vpi_get(vpiSize, item);
      if (width > 0) words.push_back({item, full, width, 0, 0});
    }
  }
  for (int kind : {vpiModule, vpiInternalScope}) {
    vpiHandle children = vpi_iterate(kind, module);
    while (children) {
      vpiHandle child = vpi_scan(children);
      if (!child) break;
      std::string name = vpi_text(child, vpiFullName);
      if (seen_[name + "/scope"]) continue;
      seen_[name + "/scope"] = true;
      walk(child);
    }
  }
}

void DesignState::collect() {
  words.clear();
  seen_.clear();
  vpiHandle roots = vpi_iterate(vpiModule, nullptr);
  while (roots) {
    vpiHandle root = vpi_scan(roots);
    if (!root) break;
    walk(root);
  }
}

std::vector<uint32_t> DesignState::read(size_t index) const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(words[index].handle, &value);
  int count = (words[index].width + 31) / 32;
  std::vector<uint32_t> data(count);
  for (int w = 0; w < count; w++) data[w] = value.value.vector[w].aval;
  if (words[index].width % 32) data[count - 1] &= (1u << (words[index].width % 32)) - 1;
  return data;
}

void DesignState::write(size_t index, const std::vector<uint32_t> &data) {
  std::vector<s_vpi_vecval> vector(data.size());
  for (size_t w = 0; w < data.size(); w++) vector[w] = {data[w], 0};
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(words[index].handle, &value, nullptr, vpiNoDelay);
}

void DesignState::flip(size_t index, int bit) {
  std::vector<uint32_t> data = read(index);
  data[bit / 32] ^= 1u << (bit % 32);
  write(index, data);
}

DesignState::Snapshot DesignState::snapshot() const {
  Snapshot values(words.size());
  for (size_t i = 0; i < words.size(); i++) values[i] = read(i);
  return values;
}

DesignState::Snapshot DesignState::snapshot(const std::vector<size_t> &which) const {
  Snapshot values(words.size());
  for (size_t i : which) values[i] = read(i);
  return values;
}

std::vector<size_t> DesignState::arrays_of_depth(int depth) const {
  std::vector<size_t> result;
  for (size_t i = 0; i < words.size(); i++)
    if (words[i].depth == depth) result.push_back(i);
  return result;
}

std::vector<size_t> DesignState::plain_registers() const {
  std::vector<size_t> result;
  for (size_t i = 0; i < words.size(); i++)
    if (!words[i].depth) result.push_back(i);
  return result;
}

std::vector<size_t> changed_words(const DesignState::Snapshot &before, const DesignState::Snapshot &after,
                                  const std::vector<size_t> &which) {
  std::vector<size_t> result;
  for (size_t i : which)
    if (before[i] != after[i]) result.push_back(i);
  return result;
}

bool recovery_units_present(const DesignState &state) {
  // an undo entry holds a 13-bit word address and 64 data bits before its check bits
  for (const StorageWord &word : state.words)
    if (word.depth == 256 && word.width >= 13 + 64) return true;
  return false;
}

// model feed

RecoveryWatch::RecoveryWatch(Bench &bench) : bench_(bench) {
  ret_valid_ = bench.core_signal(0, "ret_valid");
  ret_step_ = bench.core_signal(0, "ret_step");
  ret_kind_ = bench.core_signal(0, "ret_trap_kind");
  ret_cause_ = bench.core_signal(0, "ret_trap_cause");
  ret_input_ = bench.core_signal(0, "ret_input_read");
  ret_data_ = bench.core_signal(0, "ret_rd_data");
  ret_insn_ = bench.core_signal(0, "ret_insn");
  dev_valid_ = bench.core_signal(0, "dev_req_valid");
  dev_addr_ = bench.core_signal(0, "dev_req_addr");
  dev_size_ = bench.core_signal(0, "dev_req_size");
  dev_write_ = bench.core_signal(0, "dev_req_write");
  dev_wdata_ = bench.core_signal(0, "dev_req_wdata");
  dev_rsp_ = bench.core_signal(0, "dev_rsp_valid");
  hold_ = bench.core_signal(0, "ckpt_hold");
  tap_ = bench.core_signal(0, "ckpt_tap_valid");
  flush_ = bench.core_signal(0, "ctl_flush");
  halt_ = bench.core_signal(0, "ctl_halt");
  checker_flush_ = bench.core_signal(1, "ctl_flush");
  fetch_ = bench.core_signal(0, "imem_req_valid");
  wfi_ = bench.core_signal(0, "stat_wfi");
  trace_ = plusarg_number("trace_recovery", 0) != 0;
  ready_ = ret_valid_ && ret_step_ && ret_kind_ && ret_cause_ && ret_input_ && ret_data_ && ret_insn_ && dev_valid_ &&
           dev_addr_ && dev_size_ && dev_write_ && dev_wdata_ && dev_rsp_ && hold_ && tap_ && flush_ && halt_ &&
           checker_flush_ && fetch_ && wfi_;
  if (!bench.model().recovery()) fail("recovery units not found in the design, the rollback path cannot be checked");
  bench.monitors.push_back([this] { sample(); });
}

bool RecoveryWatch::store_insn(uint32_t insn, uint64_t rd_value) const {
  if ((insn & 3) != 3) {
    uint32_t funct3 = (insn >> 13) & 7, op = insn & 3;
    return (op == 0 || op == 2) && (funct3 == 6 || funct3 == 7);
  }
  uint32_t opcode = insn & 0x7F;
  if (opcode == 0x23) return true;
  if (opcode != 0x2F) return false;
  uint32_t funct5 = insn >> 27;
  if (funct5 == 0x02) return false;
  if (funct5 == 0x03) return rd_value == 0;
  return true;
}

void RecoveryWatch::sample() {
  if (!ready_ || bench_.functional_in_reset()) {
    last_dev_ = last_flush_ = last_checker_flush_ = held_ = device_open_ = false;
    axi_open_ = axi_late_ = awaiting_issue_ = false;
    return;
  }
  Recovery *model = this->model();
  if (!model) return;
  uint64_t cycle = bench_.cycle();
  Vcw_dcls_top *top = bench_.top();

  bool flush = bench_.value(flush_);
  if (flush && !last_flush_) {
    flushes.push_back(cycle);
    model->flush(cycle);
    awaiting_resume_ = true;
    device_open_ = false;
    held_ = false;
  }
  last_flush_ = flush;
  bool checker_flush = bench_.value(checker_flush_);
  if (checker_flush && !last_checker_flush_) checker_flushes.push_back(cycle);
  last_checker_flush_ = checker_flush;

  // The comparators stay masked through the restore, in which a flipped register of one core still
  // differs, so the testbench compares again from the resume like the design.
  if (awaiting_resume_ && !flush && !bench_.value(halt_)) {
    awaiting_resume_ = false;
    resumes.push_back(cycle);
    bench_.clear_divergence();
    if (on_resume) on_resume(cycle);
  }

  // a wfi waiting in the running main core
  if (bench_.value(wfi_) && !flush && !bench_.value(halt_)) model->wfi(cycle);

  // checkpoint hold and tap, a hold released without a tap reuses the newest checkpoint
  bool hold = bench_.value(hold_);
  bool tap = bench_.value(tap_);
  if (hold) model->hold(cycle);
  if (trace_ && hold != held_) note("trace: ckpt_hold %d at step %lu", hold, model->next_step());
  if (trace_ && tap) note("trace: tap at step %lu", model->next_step());
  if (tap) {
    model->tap(cycle, model->next_step());
    taps.push_back(cycle);
    tapped_in_hold_ = true;
    if (on_tap) on_tap(cycle);
  }
  if (held_ && !hold && !tapped_in_hold_) model->reuse(cycle, model->next_step());
  if (!hold) tapped_in_hold_ = false;
  held_ = hold;

  // device accesses at the gate and on the bus
  bool dev = bench_.value(dev_valid_);
  if (dev && !last_dev_) {
    Recovery::Request request;
    request.address = uint32_t(bench_.value(dev_addr_));
    request.size = int(bench_.value(dev_size_));
    request.write = bench_.value(dev_write_);
    request.data = bench_.value(dev_wdata_);
    model->present(cycle, request);
    if (trace_) note("trace: device %s 0x%08x presented at step %lu", request.write ? "write" : "read", request.address,
                     model->next_step());
    device_open_ = true;
    device_answered_ = false;
    device_register_ = (request.address & ~0xFFFu) == kRegsBase;
  }
  last_dev_ = dev;
  bool arvalid = top->axi_arvalid, awvalid = top->axi_awvalid;
  if ((arvalid && !last_arvalid_) || (awvalid && !last_awvalid_)) {
    axi_requests++;
    axi_open_ = true;
    open_address_ = arvalid && !last_arvalid_ ? top->axi_araddr : top->axi_awaddr;
    if (trace_) note("trace: AXI request, %u hold cycles", model->hold_cycles());
    if (!awaiting_issue_ || model->commit_cycle() + 2 > cycle)
      fail("recovery: AXI request in cycle %lu without a compared access and a validated checkpoint two cycles "
           "before (%s, validation in cycle %lu, %s)",
           cycle, model->gate_state().c_str(), model->last_validation(),
           awaiting_issue_ ? ("commit in cycle " + std::to_string(model->commit_cycle())).c_str()
                           : "no commit awaiting its request");
    awaiting_issue_ = false;
  }
  last_arvalid_ = arvalid;
  last_awvalid_ = awvalid;
  // a response after a bus timeout is discarded by the master, the timeout is the recorded response
  bool handshake = (top->axi_rvalid && top->axi_rready) || (top->axi_bvalid && top->axi_bready);
  if (handshake && !axi_late_) {
    if (top->axi_rvalid) model->respond(cycle, {top->axi_rdata, top->axi_rresp >= 2});
    else model->respond(cycle, {0, top->axi_bresp >= 2});
  }
  if (handshake) axi_open_ = axi_late_ = false;
  if (device_open_ && !device_answered_ && bench_.value(dev_rsp_)) {
    if (axi_open_ && !device_register_) {
      if (trace_) note("trace: bus timeout, the transaction stays open");
      bench_.model().report(cw_tlm::kFaultBusTimeout);
      bench_.model().bus_error_address(open_address_);
      model->respond(cycle, {0, true});
      axi_open_ = false;
      axi_late_ = true;
    }
    // behind an open late response an AXI access completes at once with an error and is not issued,
    // and one cut by the safe state is answered at its bus timeout without being issued
    if (awaiting_issue_) {
      if (!axi_late_ && !top->safe_state) fail("recovery: committed AXI access answered in cycle %lu without its request", cycle);
      model->respond(cycle, {0, true});
      awaiting_issue_ = false;
    }
    model->returned(cycle);
  }
  if (device_open_ && bench_.value(dev_rsp_)) device_answered_ = true;
  if (device_register_ && bench_.value(dev_rsp_)) device_register_ = false;

  // model findings as they come, for the log
  while (noted_violations_ < model->violations().size()) note("model: %s", model->violations()[noted_violations_++].c_str());
  if (!noted_escalation_ && !model->escalations().empty()) {
    noted_escalation_ = true;
    note("model: escalation by rule %d in cycle %lu, %s", model->escalations()[0].rule, model->escalations()[0].cycle,
         model->escalations()[0].reason.c_str());
  }

  // retire port
  if (bench_.value(ret_valid_)) {
    Recovery::Event event;
    event.step = bench_.value(ret_step_);
    event.kind = Recovery::Kind(bench_.value(ret_kind_));
    event.cause = int(bench_.value(ret_cause_));
    event.input_read = bench_.value(ret_input_);
    uint32_t insn = uint32_t(bench_.value(ret_insn_));
    event.csr = event.input_read ? int(insn >> 20) : 0;
    if (event.csr == 0xC02) event.csr = 0xB02;
    event.value = bench_.value(ret_data_);
    // older instructions can still retire after the access is presented, so its own event follows the response
    event.device = device_open_ && device_answered_ && event.kind != Recovery::kInterrupt && event.kind != Recovery::kDebug;
    event.store = !event.device && event.kind == Recovery::kRetire && store_insn(insn, event.value);
    if (event.device) device_open_ = false;
    model->retire(cycle, event);
    retirements++;
    last_retire = cycle;
    last_step = event.step;
    if (on_retire) on_retire(cycle, event);
  }

  // The gate commits in the first cycle the model allows, and an alarm after that cycle does not take
  // the commit back, so it is decided here rather than when the AXI request shows. The register block
  // answers a committed access at once.
  model->advance(cycle);
  if (model->can_commit(cycle)) {
    model->commit(cycle);
    if (device_register_)
      model->respond(cycle, {0, false});
    else
      awaiting_issue_ = true;
  }
}

void RecoveryWatch::finish(const char *what) {
  Recovery *model = this->model();
  if (!model) return;
  for (size_t i = 0; i < model->violations().size() && i < 5; i++)
    fail("%s: model rule broken at %s", what, model->violations()[i].c_str());
  if (model->bus_transactions() != axi_requests)
    note("%s: %lu AXI requests against %lu commits of the model (register accesses included)", what, axi_requests,
         model->bus_transactions());
}
