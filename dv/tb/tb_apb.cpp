#include "tb.h"

std::shared_ptr<ApbMaster::Op> ApbMaster::post(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  auto op = std::make_shared<Op>();
  op->write = write;
  op->addr = addr;
  op->data = write ? data : 0;
  op->strb = write ? strb : 0;
  queue_.push_back(op);
  return op;
}

void ApbMaster::drive() {
  bool active = state_ != 0 && current_;
  top_->apb_psel = active;
  top_->apb_penable = state_ == 2;
  top_->apb_pwrite = active && current_->write;
  top_->apb_paddr = active ? current_->addr : 0;
  top_->apb_pwdata = active ? current_->data : 0;
  top_->apb_pstrb = active ? current_->strb : 0;
  top_->apb_pprot = 0;
}

void ApbMaster::sample() {
  if (state_ == 1) {
    state_ = 2;
    wait_ = 0;
    return;
  }
  if (state_ == 2) {
    if (!top_->apb_pready) {
      if (++wait_ == 100000) fail("apb: no PREADY for 0x%05x after %lu cycles", current_->addr, wait_);
      return;
    }
    current_->rdata = top_->apb_prdata;
    current_->slverr = top_->apb_pslverr;
    if (strict && (current_->write || current_->slverr) && current_->rdata)
      fail("apb: PRDATA 0x%08x on a %s", current_->rdata, current_->write ? "write" : "failed read");
    current_->done = true;
    current_.reset();
    state_ = 0;
  }

  // back-to-back transfers go straight from access to the next setup
  if (state_ == 0 && !queue_.empty()) {
    current_ = queue_.front();
    queue_.pop_front();
    state_ = 1;
  }
}
