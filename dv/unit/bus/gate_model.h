#pragma once

#include <cstdint>
#include <deque>

// cycle model of the commit gate, written from the interface rules
namespace gate {

const uint32_t kRegsBase = 0x80020000u;
const uint32_t kRegsMask = 0xFFFFF000u;
const int kCompareLatency = 4;

// record words, one check flag bit each
const uint32_t kWordReq = 1u << 0;
const uint32_t kWordWdata = 1u << 1;
const uint32_t kWordRdata = 1u << 2;
const uint32_t kWordRsp = 1u << 3;
const uint32_t kWordsData = kWordWdata | kWordRdata | kWordRsp;

struct Request {
  bool valid = false;
  uint32_t addr = 0;
  int size = 0;
  bool write = false;
  uint64_t wdata = 0;
  bool priv = false;
};

struct Inputs {
  bool rst_n = true;
  uint32_t timeout = 64;
  bool split = false;
  bool cmp_armed = true;
  bool cmp_alarm = false;
  bool drop = false;
  Request req;
  bool ckpt_done = true;
  uint32_t ckpt_tag = 0;
  bool replay_arm = false;
  uint32_t replay_tag = 0;
  bool rec_retire = false;
  bool reg_req_ready = true;
  bool reg_rsp_valid = false;
  uint32_t reg_rsp_rdata = 0;
  bool reg_rsp_err = false;
  bool mst_req_ready = true;
  bool mst_req_blocked = false;
  bool mst_rsp_valid = false;
  uint64_t mst_rsp_rdata = 0;
  bool mst_rsp_err = false;
};

struct Record {
  bool valid = false;
  bool done = false;
  Request req;
  uint64_t rdata = 0;
  bool err = false;
  uint32_t tag = 0;
};

// status that follows the inputs of the same cycle
struct Status {
  bool replay_armed = false;
  bool ckpt_wait = false;
  bool rsp_wait = false;
  bool parked = false;
  bool ckpt_req = false;
};

struct Outputs {
  bool rsp_valid = false;
  uint64_t rsp_rdata = 0;
  bool rsp_err = false;
  bool reg_valid = false;
  uint32_t reg_addr = 0;
  bool reg_write = false;
  uint32_t reg_wdata = 0;
  bool mst_valid = false;
  Request mst;
  bool timeout = false;
  uint32_t timeout_addr = 0;
  bool mismatch = false;
  Record view;
  // check flags of the words read in the cycle before
  uint32_t single = 0;
  uint32_t uncorrectable = 0;
};

enum class Phase { kIdle, kWaiting, kIssued, kFromRecord, kRefused };
enum class Target { kNone, kReg, kAxi, kError };

class Model {
 public:
  Outputs out;

  void reset() {
    out = Outputs();
    phase_ = Phase::kIdle;
    prev_valid_ = false;
    prev_rsp_ = false;
    bus_ = Target::kNone;
    draining_ = false;
    replay_armed_ = false;
    stored_ = Record();
    held_ = Request();
    issues = 0;
    corrected = 0;
    uncorrect = 0;
  }

  // counts requests that left on the register or axi port
  int issues = 0;

  Status status(uint64_t cycle, const Inputs& in) const {
    Status st;
    bool drop = in.drop || (!in.split && in.cmp_alarm);
    bool compared = split_ || (cycle >= start_cycle_ + kCompareLatency && in.cmp_armed);
    bool ckpt_ok = ckpt_seen_ || in.ckpt_done;
    st.replay_armed = replay_armed_;
    st.ckpt_wait = phase_ == Phase::kWaiting && in.req.valid && !drop && compared && !ckpt_ok;
    // past its compare and checkpoint, an access waits for its response until it is returned:
    // in the commit cycle, held behind an earlier access, issued, or answered from the record
    bool passed = phase_ == Phase::kWaiting && !drop && compared && ckpt_ok;
    bool from_record = phase_ == Phase::kFromRecord;
    st.rsp_wait = in.req.valid && (passed || from_record || phase_ == Phase::kIssued);
    st.parked = in.req.valid && (phase_ == Phase::kRefused || phase_ == Phase::kIssued);
    st.ckpt_req = phase_ == Phase::kIdle && in.req.valid && (!prev_valid_ || prev_rsp_);
    return st;
  }

  void step(uint64_t cycle, const Inputs& in) {
    Outputs next = out;
    next.rsp_valid = false;
    next.rsp_rdata = 0;
    next.rsp_err = false;
    next.timeout = false;
    next.mismatch = false;

    // the gate serves the payload it saw at presentation, later changes are the comparator's
    const Request& req = (phase_ == Phase::kIdle) ? in.req : held_;
    bool start = in.req.valid && (!prev_valid_ || prev_rsp_);
    bool drop = in.drop || (!in.split && in.cmp_alarm);

    // bus side
    // The timeout counts from the cycle in which the master takes the request, one cycle before
    // its axi valid rises. The quiesced master of the safe state never takes it, so there the
    // count runs on.
    bool held = bus_ == Target::kAxi && out.mst_valid && !in.mst_req_ready && !in.drop;
    bool done = false;
    bool expire = false;
    uint64_t done_rdata = 0;
    bool done_err = false;
    if (bus_ == Target::kReg && in.reg_rsp_valid) {
      done = true;
      done_rdata = (bus_addr_ & 4) ? (uint64_t(in.reg_rsp_rdata) << 32) : in.reg_rsp_rdata;
      done_err = in.reg_rsp_err;
    } else if (bus_ == Target::kAxi && in.mst_rsp_valid) {
      done = true;
      done_rdata = in.mst_rsp_rdata;
      done_err = in.mst_rsp_err;
    } else if (held && in.mst_req_blocked) {
      // the other core's timed-out transfer holds the channel: withdrawn, answered with an error
      done = true;
      done_err = true;
      next.mst_valid = false;
    } else if (bus_ == Target::kAxi && !held && left_ == 0) {
      done = true;
      done_err = true;
      // a request the quiesced master never took did not reach the bus, so nothing is reported
      next.timeout = !(in.drop && out.mst_valid && !in.mst_req_ready);
      next.timeout_addr = next.timeout ? bus_addr_ : out.timeout_addr;
      expire = true;
    } else if (bus_ == Target::kError) {
      done = true;
      done_err = true;
    }
    bool drain_next = draining_;
    if (expire) {
      drain_next = true;
    } else if (draining_ && in.mst_rsp_valid) {
      drain_next = false;
    }
    if (out.reg_valid && in.reg_req_ready) next.reg_valid = false;
    if (out.mst_valid && in.mst_req_ready) next.mst_valid = false;

    // core side
    bool issue = false;
    bool commit_armed = false;
    Target target = Target::kNone;
    uint32_t commit_tag = 0;
    switch (phase_) {
      case Phase::kIdle:
        if (start) {
          phase_ = drop ? Phase::kRefused : Phase::kWaiting;
          start_cycle_ = cycle;
          split_ = in.split;
          // the request goes out in this cycle, so an answer in the same cycle counts
          ckpt_seen_ = in.ckpt_done;
          tag_ = in.ckpt_tag;
          held_ = req;
        }
        break;
      case Phase::kWaiting: {
        bool ckpt_ok = ckpt_seen_ || in.ckpt_done;
        commit_tag = ckpt_seen_ ? tag_ : in.ckpt_tag;
        if (in.ckpt_done && !ckpt_seen_) {
          ckpt_seen_ = true;
          tag_ = in.ckpt_tag;
        }
        // the compare counts only where the comparator is armed
        bool compared = split_ || (cycle >= start_cycle_ + kCompareLatency && in.cmp_armed);
        if (!in.req.valid) {
          phase_ = Phase::kIdle;
        } else if (drop) {
          phase_ = Phase::kRefused;
        } else if (compared && ckpt_ok && (bus_ == Target::kNone || replay_armed_)) {
          if (replay_armed_) {
            commit_armed = true;
            if (matches(req)) {
              phase_ = Phase::kFromRecord;
            } else {
              next.mismatch = true;
              phase_ = Phase::kRefused;
            }
          } else {
            issue = true;
            bool in_regs = (req.addr & kRegsMask) == kRegsBase;
            bool reg_ok = req.size == 2 && (req.addr & 3) == 0;
            target = in_regs ? (reg_ok ? Target::kReg : Target::kError)
                             : (draining_ ? Target::kError : Target::kAxi);
            phase_ = Phase::kIssued;
          }
        }
        break;
      }
      case Phase::kIssued:
        if (!in.req.valid) {
          phase_ = Phase::kIdle;
        } else if (done) {
          next.rsp_valid = true;
          next.rsp_rdata = done_rdata;
          next.rsp_err = done_err;
          phase_ = Phase::kIdle;
        }
        break;
      case Phase::kFromRecord:
        if (!in.req.valid) {
          phase_ = Phase::kIdle;
        } else if (out.view.done && !view_double()) {
          next.rsp_valid = true;
          next.rsp_rdata = out.view.rdata;
          next.rsp_err = out.view.err;
          phase_ = Phase::kIdle;
        } else if (view_double()) {
          next.mismatch = true;
          phase_ = Phase::kRefused;
        }
        break;
      case Phase::kRefused:
        if (!in.req.valid) phase_ = Phase::kIdle;
        break;
    }

    // replay arming
    // only the request word decides the arm, and another word counts once the record is armed
    if (in.replay_arm) {
      bool hit = out.view.valid && out.view.tag == in.replay_tag;
      replay_armed_ = hit;
      next.mismatch = view_req_double() || (hit && view_double());
    } else if (commit_armed) {
      replay_armed_ = false;
    }

    // bus state and record
    if (bus_ == Target::kAxi && !done && !held) left_--;
    Record stored_next = stored_;
    if (issue) {
      issues += (target == Target::kReg || target == Target::kAxi) ? 1 : 0;
      bus_ = target;
      bus_addr_ = req.addr;
      left_ = in.timeout;
      if (target == Target::kReg) {
        next.reg_valid = true;
        next.reg_addr = req.addr & 0xFFF;
        next.reg_write = req.write;
        next.reg_wdata = uint32_t(req.wdata);
      } else if (target == Target::kAxi) {
        next.mst_valid = true;
        next.mst = req;
      }
      stored_next.valid = true;
      stored_next.done = false;
      stored_next.req = req;
      stored_next.rdata = 0;
      stored_next.err = false;
      stored_next.tag = commit_tag;
    } else if (done) {
      bus_ = Target::kNone;
      stored_next.done = true;
      stored_next.rdata = done_rdata;
      stored_next.err = done_err;
    }
    // a validation retires the record unless a commit rewrites it in the same cycle
    if (in.rec_retire && !issue) stored_next.valid = false;

    // the flags of this cycle's words reach the port in the next one, and a write stores a fresh
    // codeword
    next.single = visible(corrected);
    next.uncorrectable = visible(uncorrect);
    if (issue) {
      corrected = 0;
      uncorrect = 0;
    } else {
      if (done) {
        corrected &= ~(kWordRdata | kWordRsp);
        uncorrect &= ~(kWordRdata | kWordRsp);
      }
      if (in.rec_retire) {
        corrected &= ~kWordReq;
        uncorrect &= ~kWordReq;
      }
    }

    // the read port decodes the stored words in the same cycle, and hides the record while its
    // request word is uncorrectable
    stored_ = stored_next;
    next.view = stored_;
    next.view.valid = stored_.valid && !view_req_double();
    next.view.done = next.view.valid && stored_.done;
    draining_ = drain_next;

    prev_valid_ = in.req.valid;
    prev_rsp_ = out.rsp_valid;
    out = next;
  }

  // stored words with one bit or two bits in error, set by the test that corrupts them
  uint32_t corrected = 0;
  uint32_t uncorrect = 0;

  // the port shows the flags of the request word always and of the other words while the record
  // is present
  uint32_t visible(uint32_t words) const {
    bool present = stored_.valid && !(uncorrect & kWordReq);
    return words & (present ? ~0u : kWordReq);
  }
  bool view_double() const { return visible(uncorrect) != 0; }
  bool view_req_double() const { return (uncorrect & kWordReq) != 0; }

  // the view after a test changed the flags between two cycles
  void refresh_view() {
    out.view = stored_;
    out.view.valid = stored_.valid && !view_req_double();
    out.view.done = out.view.valid && stored_.done;
  }

 private:
  bool matches(const Request& req) const {
    const Record& r = out.view;
    return r.valid && !view_double() && r.req.addr == req.addr && r.req.size == req.size &&
           r.req.write == req.write && r.req.priv == req.priv &&
           (!req.write || r.req.wdata == req.wdata);
  }

  Phase phase_ = Phase::kIdle;
  bool prev_valid_ = false;
  bool prev_rsp_ = false;
  uint64_t start_cycle_ = 0;
  bool split_ = false;
  bool ckpt_seen_ = false;
  uint32_t tag_ = 0;
  Target bus_ = Target::kNone;
  uint32_t bus_addr_ = 0;
  uint32_t left_ = 0;
  bool draining_ = false;
  bool replay_armed_ = false;
  Record stored_;
  Request held_;
};

}  // namespace gate
