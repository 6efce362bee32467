module cw_gate_formal_chk (
    clk,
    rst_n,
    cfg_bus_timeout,
    cfg_split,
    cmp_armed,
    cmp_alarm,
    gate_drop,
    dev_req_valid,
    dev_req_addr,
    dev_req_size,
    dev_req_write,
    dev_req_wdata,
    dev_req_priv,
    dev_rsp_valid,
    dev_rsp_rdata,
    dev_rsp_err,
    gate_ckpt_done,
    gate_ckpt_tag,
    gate_commit,
    gate_state_q,
    gate_replay_arm,
    gate_replay_tag,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rec_retire,
    rec_valid,
    rec_done,
    rec_addr,
    rec_size,
    rec_write,
    rec_wdata,
    rec_priv,
    rec_rdata,
    rec_err,
    rec_tag,
    rec_double_now,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_rsp_err,
    mst_req_valid,
    mst_req_ready,
    mst_req_blocked,
    mst_req_addr,
    mst_req_size,
    mst_req_write,
    mst_req_wdata,
    mst_req_priv,
    mst_rsp_valid,
    mst_rsp_rdata,
    mst_rsp_err,
    gate_timeout,
    gate_timeout_addr,
    bus_target_q,
    bus_timer_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TAG_W = 8;

  localparam TIMER_W = 32;
  localparam REG_DATA_W = 32;
  localparam AGE_W = TIMER_W + 2;
  localparam [AGE_W-1:0] AGE_TOP = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] COMPARE_AGE = CW_ALARM_LATENCY;
  localparam [AGE_W-1:0] CKPT_MAX = 3;
  localparam GATE_STATE_W = 3;
  localparam [GATE_STATE_W-1:0] GATE_REPLAY = 3'd3;
  localparam [1:0] TARGET_MST = 2'd2;
  localparam PAYLOAD_W = CW_ADDR_W + CW_SIZE_W + 1 + CW_XLEN + 1;
  localparam REG_PAYLOAD_W = CW_REG_OFFSET_W + 1 + REG_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire [TIMER_W-1:0] cfg_bus_timeout;
  input wire cfg_split;
  input wire cmp_armed;
  input wire cmp_alarm;
  input wire gate_drop;
  input wire dev_req_valid;
  input wire [CW_ADDR_W-1:0] dev_req_addr;
  input wire [CW_SIZE_W-1:0] dev_req_size;
  input wire dev_req_write;
  input wire [CW_XLEN-1:0] dev_req_wdata;
  input wire dev_req_priv;
  input wire dev_rsp_valid;
  input wire [CW_XLEN-1:0] dev_rsp_rdata;
  input wire dev_rsp_err;
  input wire gate_ckpt_done;
  input wire [TAG_W-1:0] gate_ckpt_tag;
  input wire gate_commit;
  input wire [GATE_STATE_W-1:0] gate_state_q;
  input wire gate_replay_arm;
  input wire [TAG_W-1:0] gate_replay_tag;
  input wire gate_replay_armed;
  input wire gate_replay_mismatch;
  input wire gate_rec_retire;
  input wire rec_valid;
  input wire rec_done;
  input wire [CW_ADDR_W-1:0] rec_addr;
  input wire [CW_SIZE_W-1:0] rec_size;
  input wire rec_write;
  input wire [CW_XLEN-1:0] rec_wdata;
  input wire rec_priv;
  input wire [CW_XLEN-1:0] rec_rdata;
  input wire rec_err;
  input wire [TAG_W-1:0] rec_tag;
  input wire [CW_REC_WORDS-1:0] rec_double_now;
  input wire reg_req_valid;
  input wire reg_req_ready;
  input wire [CW_REG_OFFSET_W-1:0] reg_req_addr;
  input wire reg_req_write;
  input wire [REG_DATA_W-1:0] reg_req_wdata;
  input wire reg_rsp_valid;
  input wire [REG_DATA_W-1:0] reg_rsp_rdata;
  input wire reg_rsp_err;
  input wire mst_req_valid;
  input wire mst_req_ready;
  input wire mst_req_blocked;
  input wire [CW_ADDR_W-1:0] mst_req_addr;
  input wire [CW_SIZE_W-1:0] mst_req_size;
  input wire mst_req_write;
  input wire [CW_XLEN-1:0] mst_req_wdata;
  input wire mst_req_priv;
  input wire mst_rsp_valid;
  input wire [CW_XLEN-1:0] mst_rsp_rdata;
  input wire mst_rsp_err;
  input wire gate_timeout;
  input wire [CW_ADDR_W-1:0] gate_timeout_addr;
  input wire [1:0] bus_target_q;
  input wire [TIMER_W-1:0] bus_timer_q;

  // presentation of one access
  reg present_q;
  reg [AGE_W-1:0] age_q;
  reg split_q;
  reg alarm_early_q;
  reg alarm_compare_q;
  reg ckpt_valid_q;
  reg commit_seen_q;
  reg issued_q;
  reg replay_q;
  reg replay_window_q;
  reg arm_late_q;
  reg [PAYLOAD_W-1:0] first_q;

  wire [PAYLOAD_W-1:0] payload = {
    dev_req_addr, dev_req_size, dev_req_write, dev_req_wdata, dev_req_priv
  };
  wire live = dev_req_valid && present_q;

  // the request as first presented, which is the value its compare covers
  wire [PAYLOAD_W-1:0] first = present_q ? first_q : payload;

  // the request as the cycle before held it, which is what an issue carries
  wire [CW_ADDR_W-1:0] issued_addr = first_q[PAYLOAD_W-1-:CW_ADDR_W];
  wire [CW_SIZE_W-1:0] issued_size = first_q[CW_XLEN+2+:CW_SIZE_W];
  wire [REG_PAYLOAD_W-1:0] issued_reg = {
    issued_addr[CW_REG_OFFSET_W-1:0], first_q[CW_XLEN+1], first_q[1+:REG_DATA_W]
  };
  wire issued_in_regs = (issued_addr[CW_ADDR_W-1:CW_REG_OFFSET_W] ==
      CW_REGS_BASE[CW_ADDR_W-1:CW_REG_OFFSET_W]);
  wire issued_reg_ok = (issued_size == CW_SIZE_W32) && (issued_addr[1:0] == 2'b00);

  wire [AGE_W-1:0] age = present_q ? age_q : {AGE_W{1'b0}};
  wire split = present_q ? split_q : cfg_split;
  wire alarm = gate_drop || (!cfg_split && cmp_alarm);
  wire in_compare = (age >= COMPARE_AGE);
  wire alarm_early = (present_q && alarm_early_q) || (alarm && !in_compare);
  wire alarm_compare = (present_q && alarm_compare_q) || (alarm && in_compare);
  wire ckpt_valid = (present_q && ckpt_valid_q) || gate_ckpt_done;
  wire compared = dev_req_valid && in_compare && !alarm_compare;
  wire commit_ok = dev_req_valid && (compared || split) && !alarm_early &&
      (ckpt_valid || (CW_HAS_ROLLBACK == 0));
  wire commit_seen = present_q && commit_seen_q;
  wire replay = (present_q && replay_q) || replay_window_q || gate_replay_arm;
  wire arm_late = (present_q && arm_late_q) || (gate_replay_arm && in_compare);

  // bus side transactions
  reg mst_hold_q;
  reg mst_open_q;
  reg mst_accepted_q;
  reg mst_owned_q;
  reg [TIMER_W-1:0] mst_left_q;
  reg mst_expired_q;
  reg [CW_ADDR_W-1:0] mst_addr_q;
  reg reg_hold_q;
  reg reg_open_q;
  reg reg_accepted_q;
  reg reg_owned_q;
  reg reg_upper_q;
  reg [TIMER_W-1:0] timeout_q;

  wire [PAYLOAD_W-1:0] mst_payload = {
    mst_req_addr, mst_req_size, mst_req_write, mst_req_wdata, mst_req_priv
  };
  wire [REG_PAYLOAD_W-1:0] reg_payload = {reg_req_addr, reg_req_write, reg_req_wdata};
  wire mst_issue = mst_req_valid && !mst_hold_q;
  wire reg_issue = reg_req_valid && !reg_hold_q;
  wire issued = (present_q && issued_q) || mst_issue || reg_issue;
  wire mst_open = mst_open_q || mst_issue;
  // the timer holds while the master has not taken the request, except in the safe state
  wire mst_held = mst_req_valid && !mst_req_ready && !gate_drop;
  wire [TIMER_W-1:0] mst_left = mst_issue ? timeout_q : mst_left_q;
  wire mst_expired = mst_open_q && mst_expired_q;
  wire mst_last = mst_open && !mst_expired && !mst_held && (mst_left == {TIMER_W{1'b0}});
  // refused by the master behind the other core's timed-out transfer, so never taken
  wire mst_blocked = mst_open && !mst_expired && mst_held && mst_req_blocked;
  wire mst_owned = live && (mst_owned_q || mst_issue);
  wire reg_owned = live && (reg_owned_q || reg_issue);
  wire own_mst_rsp = mst_rsp_valid && mst_owned && !mst_expired;
  wire own_reg_rsp = reg_rsp_valid && reg_owned;
  wire own_rsp = own_mst_rsp || own_reg_rsp;
  wire [CW_XLEN-1:0] own_rdata = own_reg_rsp ?
      (reg_upper_q ? {reg_rsp_rdata, {REG_DATA_W{1'b0}}} : {{REG_DATA_W{1'b0}}, reg_rsp_rdata}) :
      mst_rsp_rdata;
  wire own_err = own_reg_rsp ? reg_rsp_err : mst_rsp_err;
  wire timeout_due = mst_owned && mst_last && !mst_rsp_valid;

  // every history term of a property is a register cleared by the reset, because a reset pulse
  // that no clock edge samples would leave $past and |=> looking at the cycle before the clear
  reg run_q;
  reg split_last_q;
  reg commit_ok_q;
  reg [PAYLOAD_W-1:0] mst_payload_q;
  reg [REG_PAYLOAD_W-1:0] reg_payload_q;
  reg own_rsp_q;
  reg [CW_XLEN-1:0] own_rdata_q;
  reg own_err_q;
  reg timeout_owed_q;
  reg timeout_fired_q;
  reg blocked_q;
  reg blocked_owed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      split_last_q <= 1'b0;
      commit_ok_q <= 1'b0;
      mst_payload_q <= {PAYLOAD_W{1'b0}};
      reg_payload_q <= {REG_PAYLOAD_W{1'b0}};
      own_rsp_q <= 1'b0;
      own_rdata_q <= {CW_XLEN{1'b0}};
      own_err_q <= 1'b0;
      timeout_owed_q <= 1'b0;
      timeout_fired_q <= 1'b0;
      blocked_q <= 1'b0;
      blocked_owed_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      split_last_q <= cfg_split;
      commit_ok_q <= compared || split;
      mst_payload_q <= mst_payload;
      reg_payload_q <= reg_payload;
      own_rsp_q <= own_rsp;
      own_rdata_q <= own_rdata;
      own_err_q <= own_err;
      timeout_owed_q <= timeout_due && dev_req_valid && !dev_rsp_valid;
      timeout_fired_q <= mst_last && !mst_rsp_valid && !(gate_drop && mst_req_valid && !mst_req_ready);
      blocked_q <= mst_blocked;
      blocked_owed_q <= mst_owned && mst_blocked && dev_req_valid && !dev_rsp_valid;
    end
  end

  // bounds hold only while the register block, the checkpoint hook and the comparator keep up
  reg slow_q;
  reg [TIMER_W-1:0] timeout_max_q;

  wire [TIMER_W-1:0] timeout_max = (cfg_bus_timeout > timeout_max_q) ?
      cfg_bus_timeout : timeout_max_q;
  wire [AGE_W-1:0] timeout_wide = {{(AGE_W - TIMER_W) {1'b0}}, timeout_max};
  // an earlier axi transaction can wait one cycle for the master before its timer starts
  wire [AGE_W-1:0] bus_wait = timeout_wide + 1'b1;
  wire [AGE_W-1:0] issue_limit = ((bus_wait > COMPARE_AGE) ? bus_wait : COMPARE_AGE) + 2;
  wire [AGE_W-1:0] answer_limit = issue_limit + ((timeout_wide > 1) ? timeout_wide : 1) + 3;
  wire unresponsive = cfg_split || (live && !cmp_armed) ||
      (live && (age > CKPT_MAX) && !ckpt_valid && (CW_HAS_ROLLBACK != 0)) ||
      (reg_hold_q && !reg_req_ready) || (reg_accepted_q && !reg_rsp_valid) ||
      (mst_hold_q && !mst_req_ready && !gate_drop);
  wire slow = slow_q || gate_replay_arm || unresponsive;

  // the record bound allows arms, and counts from an access presented while the record is armed
  reg late_q;
  reg armed_seen_q;
  reg refused_q;

  wire late = late_q || unresponsive;
  wire armed_seen = (present_q && armed_seen_q) || (dev_req_valid && gate_replay_armed);
  wire refused = (present_q && refused_q) || gate_replay_mismatch;
  wire [AGE_W-1:0] record_limit = ((timeout_wide > 3) ? timeout_wide : 3) + 4;
  wire [AGE_W-1:0] record_left = {{(AGE_W - TIMER_W) {1'b0}}, mst_left_q} + age;
  wire [AGE_W-1:0] record_most = {{(AGE_W - TIMER_W) {1'b0}}, timeout_max_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= 1'b0;
      age_q <= {AGE_W{1'b0}};
      split_q <= 1'b0;
      alarm_early_q <= 1'b0;
      alarm_compare_q <= 1'b0;
      ckpt_valid_q <= 1'b0;
      commit_seen_q <= 1'b0;
      issued_q <= 1'b0;
      replay_q <= 1'b0;
      replay_window_q <= 1'b0;
      arm_late_q <= 1'b0;
      first_q <= {PAYLOAD_W{1'b0}};
    end else begin
      present_q <= dev_req_valid && !dev_rsp_valid;
      age_q <= (age == AGE_TOP) ? AGE_TOP : age + 1'b1;
      split_q <= split;
      alarm_early_q <= alarm_early;
      alarm_compare_q <= alarm_compare;
      ckpt_valid_q <= ckpt_valid;
      commit_seen_q <= commit_seen || commit_ok;
      issued_q <= issued;
      replay_q <= replay;
      arm_late_q <= arm_late;
      first_q <= first;
      // the gate may hold an armed record until an access commits with no arm after its compare
      if (gate_replay_arm) begin
        replay_window_q <= 1'b1;
      end else if (gate_replay_mismatch ||
          (present_q && !arm_late && (dev_rsp_valid || mst_issue || reg_issue))) begin
        replay_window_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mst_hold_q <= 1'b0;
      mst_open_q <= 1'b0;
      mst_accepted_q <= 1'b0;
      mst_owned_q <= 1'b0;
      mst_left_q <= {TIMER_W{1'b0}};
      mst_expired_q <= 1'b0;
      mst_addr_q <= {CW_ADDR_W{1'b0}};
      reg_hold_q <= 1'b0;
      reg_open_q <= 1'b0;
      reg_accepted_q <= 1'b0;
      reg_owned_q <= 1'b0;
      reg_upper_q <= 1'b0;
      timeout_q <= {TIMER_W{1'b0}};
      timeout_max_q <= {TIMER_W{1'b0}};
      slow_q <= 1'b0;
      late_q <= 1'b0;
      armed_seen_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      mst_hold_q <= mst_req_valid && !mst_req_ready && !mst_blocked;
      mst_open_q <= mst_open && !mst_rsp_valid && !mst_blocked;
      mst_accepted_q <= (mst_accepted_q || (mst_req_valid && mst_req_ready)) && !mst_rsp_valid;
      mst_owned_q <= mst_owned;
      mst_left_q <= ((mst_left == {TIMER_W{1'b0}}) || mst_held) ? mst_left : mst_left - 1'b1;
      mst_expired_q <= mst_open && (mst_expired || (mst_last && !mst_rsp_valid));
      reg_hold_q <= reg_req_valid && !reg_req_ready;
      reg_open_q <= (reg_open_q || reg_issue) && !reg_rsp_valid;
      reg_accepted_q <= (reg_accepted_q || (reg_req_valid && reg_req_ready)) && !reg_rsp_valid;
      reg_owned_q <= reg_owned;
      if (mst_issue) begin
        mst_addr_q <= mst_req_addr;
      end
      if (reg_issue) begin
        reg_upper_q <= reg_req_addr[2];
      end
      timeout_q <= cfg_bus_timeout;
      timeout_max_q <= timeout_max;
      slow_q <= slow;
      late_q <= late;
      armed_seen_q <= armed_seen;
      refused_q <= refused;
    end
  end

  // record the checker expects, written at each commit that is not answered from the record
  reg tag_ok_q;
  reg [TAG_W-1:0] tag_q;
  reg ref_present_q;
  reg [PAYLOAD_W-1:0] ref_req_q;
  reg [TAG_W-1:0] ref_tag_q;
  reg ref_issue_q;
  reg ref_mst_q;
  reg ref_reg_q;
  reg ref_upper_q;
  reg ref_done_q;
  reg [CW_XLEN-1:0] ref_rdata_q;
  reg ref_err_q;
  reg expect_armed_q;
  reg from_record_q;
  reg mismatch_q;

  wire tag_ok = (present_q && tag_ok_q) || gate_ckpt_done;
  wire [TAG_W-1:0] tag = (present_q && tag_ok_q) ? tag_q : gate_ckpt_tag;
  wire ref_write = gate_commit && !expect_armed_q;
  wire ref_mst = ref_mst_q || (ref_issue_q && mst_issue);
  wire ref_mst_rsp = ref_mst && mst_rsp_valid && !mst_expired;
  wire ref_mst_expire = ref_mst && mst_last && !mst_rsp_valid;
  wire ref_mst_blocked = ref_mst && mst_blocked;
  wire ref_reg_rsp = ref_reg_q && reg_rsp_valid;
  wire ref_err_target = ref_issue_q && !mst_issue && !reg_issue;
  wire ref_complete = ref_mst_rsp || ref_mst_expire || ref_mst_blocked || ref_reg_rsp ||
      ref_err_target;
  wire [CW_XLEN-1:0] ref_reg_lanes = ref_upper_q ? {reg_rsp_rdata, {REG_DATA_W{1'b0}}} :
      {{REG_DATA_W{1'b0}}, reg_rsp_rdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_ok_q <= 1'b0;
      tag_q <= {TAG_W{1'b0}};
      ref_present_q <= 1'b0;
      ref_req_q <= {PAYLOAD_W{1'b0}};
      ref_tag_q <= {TAG_W{1'b0}};
      ref_issue_q <= 1'b0;
      ref_mst_q <= 1'b0;
      ref_reg_q <= 1'b0;
      ref_upper_q <= 1'b0;
      ref_done_q <= 1'b0;
      ref_rdata_q <= {CW_XLEN{1'b0}};
      ref_err_q <= 1'b0;
    end else begin
      tag_ok_q <= tag_ok;
      tag_q <= tag;
      ref_issue_q <= ref_write;
      if (ref_write) begin
        ref_present_q <= 1'b1;
        ref_req_q <= first;
        ref_tag_q <= tag;
        ref_done_q <= 1'b0;
        ref_rdata_q <= {CW_XLEN{1'b0}};
        ref_err_q <= 1'b0;
      end else begin
        if (gate_rec_retire) begin
          ref_present_q <= 1'b0;
        end
        if (ref_complete) begin
          ref_done_q <= 1'b1;
          ref_rdata_q <= ref_reg_rsp ? ref_reg_lanes :
              (ref_mst_rsp ? mst_rsp_rdata : {CW_XLEN{1'b0}});
          ref_err_q <= ref_reg_rsp ? reg_rsp_err : (ref_mst_rsp ? mst_rsp_err : 1'b1);
        end
      end
      ref_mst_q <= ref_mst && !ref_mst_rsp && !ref_mst_expire && !ref_mst_blocked;
      ref_reg_q <= (ref_reg_q && !reg_rsp_valid) || (ref_issue_q && reg_issue);
      if (ref_issue_q && reg_issue) begin
        ref_upper_q <= reg_req_addr[2];
      end
    end
  end

  // the gate decodes the record in the cycle that uses it, so it sees the model's record at once
  wire [PAYLOAD_W-1:0] rec_req = {rec_addr, rec_size, rec_write, rec_wdata, rec_priv};
  wire rec_uncorr = |rec_double_now;
  wire arm_hit = rec_valid && (rec_tag == gate_replay_tag);
  wire arm_uncorr = rec_double_now[CW_REC_REQ] || (arm_hit && rec_uncorr);
  wire [PAYLOAD_W-1:0] view_req = ref_req_q;
  wire view_present = ref_present_q && (CW_HAS_ROLLBACK != 0);
  wire [TAG_W-1:0] view_tag = ref_tag_q;
  wire view_done = ref_done_q;
  wire [CW_XLEN-1:0] view_rdata = ref_rdata_q;
  wire view_err = ref_err_q;
  wire view_write = view_req[CW_XLEN+1];
  wire view_match = (view_req[PAYLOAD_W-1:CW_XLEN+1] == first[PAYLOAD_W-1:CW_XLEN+1]) &&
      (view_req[0] == first[0]) && (!view_write || (view_req[CW_XLEN:1] == first[CW_XLEN:1]));

  // replay from the record as the specification states it
  wire replay_commit = gate_commit && expect_armed_q;
  wire replay_live = present_q && from_record_q;
  wire mismatch_live = present_q && mismatch_q;
  wire replay_mismatch = (gate_replay_arm && arm_uncorr) ||
      (replay_commit && (!view_match || !view_present || rec_uncorr)) ||
      (!gate_replay_arm && replay_live && dev_req_valid && !dev_rsp_valid && rec_uncorr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_armed_q <= 1'b0;
      from_record_q <= 1'b0;
      mismatch_q <= 1'b0;
    end else begin
      if (gate_replay_arm) begin
        expect_armed_q <= arm_hit;
      end else if (replay_commit) begin
        expect_armed_q <= 1'b0;
      end
      from_record_q <= (replay_live && !(dev_req_valid && rec_uncorr)) ||
          (replay_commit && view_match && view_present && !rec_uncorr);
      mismatch_q <= mismatch_live ||
          (replay_commit && (!view_match || !view_present || rec_uncorr));
    end
  end

  // history of the replay properties
  wire replay_due = dev_req_valid && !dev_rsp_valid && view_done && !rec_uncorr;

  reg replay_mismatch_q;
  reg replay_commit_q;
  reg replay_due_q;
  reg replay_owed_q;
  reg [CW_XLEN-1:0] view_rdata_q;
  reg view_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_mismatch_q <= 1'b0;
      replay_commit_q <= 1'b0;
      replay_due_q <= 1'b0;
      replay_owed_q <= 1'b0;
      view_rdata_q <= {CW_XLEN{1'b0}};
      view_err_q <= 1'b0;
    end else begin
      replay_mismatch_q <= replay_mismatch;
      replay_commit_q <= replay_commit;
      replay_due_q <= replay_due;
      replay_owed_q <= replay_live && replay_due;
      view_rdata_q <= view_rdata;
      view_err_q <= view_err;
    end
  end

  // verilog_format: off
  // environment, checked as assumptions
  u_mst_rsp_open :
  assume property (@(posedge clk) disable iff (!rst_n) mst_rsp_valid |-> mst_accepted_q);

  u_reg_rsp_open :
  assume property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> reg_accepted_q);

  u_blocked_waiting :
  assume property (@(posedge clk) disable iff (!rst_n)
      mst_req_blocked |-> (mst_req_valid && !mst_req_ready && cfg_split));

  u_split_fixed :
  assume property (@(posedge clk) disable iff (!rst_n)
      (run_q && (dev_req_valid || present_q || mst_open_q || reg_open_q)) |->
      (cfg_split == split_last_q));

  u_arm_halted :
  assume property (@(posedge clk) disable iff (!rst_n)
      gate_replay_arm |-> (!dev_req_valid && !present_q && !cfg_split));

  u_retire_after :
  assume property (@(posedge clk) disable iff (!rst_n)
      gate_rec_retire |-> (!commit_seen && !gate_replay_arm && !gate_replay_armed && !cfg_split));

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (!mst_req_valid && !reg_req_valid && !dev_rsp_valid));

  // compare, checkpoint and drop before issue
  a_mst_compared :
  assert property (@(posedge clk) disable iff (!rst_n) mst_issue |-> commit_ok_q);

  a_reg_compared :
  assert property (@(posedge clk) disable iff (!rst_n) reg_issue |-> commit_ok_q);

  a_issue_validated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst_issue || reg_issue) |-> (ckpt_valid_q || (CW_HAS_ROLLBACK == 0)));

  a_dropped_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst_issue || reg_issue) |-> !(alarm_early_q || alarm_compare_q));

  // issued request
  a_mst_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      mst_issue |-> (!issued_in_regs && (mst_payload == first_q)));

  a_reg_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_issue |-> (issued_in_regs && issued_reg_ok && (reg_payload == issued_reg)));

  a_mst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mst_hold_q |-> (mst_req_valid && (mst_payload == mst_payload_q)));

  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_hold_q |-> (reg_req_valid && (reg_payload == reg_payload_q)));

  // one access outstanding, beside a timed-out axi transaction at most
  a_mst_single :
  assert property (@(posedge clk) disable iff (!rst_n) mst_issue |-> (!mst_open_q && !reg_open_q));

  a_reg_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_issue |-> (!reg_open_q && (!mst_open_q || mst_expired)));

  // responses to the core
  a_rsp_presented :
  assert property (@(posedge clk) disable iff (!rst_n) dev_rsp_valid |-> present_q);

  a_rsp_committed :
  assert property (@(posedge clk) disable iff (!rst_n) dev_rsp_valid |-> commit_seen);

  a_rsp_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dev_rsp_valid && !replay && !own_rsp_q) |-> dev_rsp_err);

  a_rsp_error_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dev_rsp_valid && !replay && !own_rsp_q) |-> (dev_rsp_rdata == {CW_XLEN{1'b0}}));

  a_rsp_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_rsp_q |-> (!dev_rsp_valid || ((dev_rsp_rdata == own_rdata_q) &&
      (dev_rsp_err == own_err_q))));

  a_rsp_kept :
  assert property (@(posedge clk) disable iff (!rst_n) own_rsp_q |-> dev_rsp_valid);

  a_timeout_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_owed_q |-> (dev_rsp_valid && dev_rsp_err));

  a_blocked_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      blocked_owed_q |-> (dev_rsp_valid && dev_rsp_err));

  a_blocked_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n) blocked_q |-> !mst_req_valid);

  a_timer_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst_open && !mst_expired) |-> ((bus_target_q == TARGET_MST) && (bus_timer_q == mst_left)));

  a_timeout_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gate_timeout == timeout_fired_q) && (!gate_timeout || (gate_timeout_addr == mst_addr_q)));

  // gate record and the first access after a resume
  // checked where the record is read, because tests rewrite its storage as an injected fault
  // some cycles before the flip that starts the rollback
  a_rec_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      (view_present && (gate_replay_arm || replay_live)) |-> (rec_uncorr || (rec_valid &&
      (rec_req == view_req) && (rec_tag == view_tag) && (rec_done == view_done) &&
      (!view_done || ((rec_rdata == view_rdata) && (rec_err == view_err))))));

  a_rec_absent :
  assert property (@(posedge clk) disable iff (!rst_n) !view_present |-> !rec_valid);

  a_rec_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done |-> rec_valid);

  a_replay_armed :
  assert property (@(posedge clk) disable iff (!rst_n) gate_replay_armed == expect_armed_q);

  a_replay_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_replay_mismatch == replay_mismatch_q);

  a_replay_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_commit_q |-> !(mst_issue || reg_issue));

  a_replay_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dev_rsp_valid && replay_live) |-> (replay_due_q && (dev_rsp_rdata == view_rdata_q) &&
      (dev_rsp_err == view_err_q)));

  a_replay_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_owed_q |-> dev_rsp_valid);

  a_replay_silent :
  assert property (@(posedge clk) disable iff (!rst_n) !(dev_rsp_valid && mismatch_live));

  // progress
  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!slow && live && (age == issue_limit) && !alarm_early && !alarm_compare) |->
      (issued || dev_rsp_valid));

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(!slow && live && (age == answer_limit) && (issued || (!alarm_early && !alarm_compare))));

  a_record_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(!late && live && armed_seen && (age == record_limit) && !alarm_early && !alarm_compare &&
      !refused));

  // helpers of the record bound in the proof
  a_left_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst_open_q && !mst_expired_q) |-> (mst_left_q <= timeout_max_q));

  a_record_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live && armed_seen && ref_mst_q) |-> (record_left <= record_most));

  a_record_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_present_q && !ref_done_q && !ref_issue_q) |-> (ref_mst_q || ref_reg_q));

  a_record_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!late && live && armed_seen && !alarm_early && !alarm_compare && !refused &&
      !dev_rsp_valid && (age > COMPARE_AGE)) |-> (gate_state_q == GATE_REPLAY));
  // verilog_format: on

endmodule

bind cw_gate cw_gate_formal_chk #(
    .TAG_W(TAG_W)
) u_gate_formal_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_bus_timeout     (cfg_bus_timeout),
    .cfg_split           (cfg_split),
    .cmp_armed           (cmp_armed),
    .cmp_alarm           (cmp_alarm),
    .gate_drop           (gate_drop),
    .dev_req_valid       (dev_req_valid),
    .dev_req_addr        (dev_req_addr),
    .dev_req_size        (dev_req_size),
    .dev_req_write       (dev_req_write),
    .dev_req_wdata       (dev_req_wdata),
    .dev_req_priv        (dev_req_priv),
    .dev_rsp_valid       (dev_rsp_valid),
    .dev_rsp_rdata       (dev_rsp_rdata),
    .dev_rsp_err         (dev_rsp_err),
    .gate_ckpt_done      (gate_ckpt_done),
    .gate_ckpt_tag       (gate_ckpt_tag),
    .gate_commit         (gate_commit),
    .gate_state_q        (gate_state_q),
    .gate_replay_arm     (gate_replay_arm),
    .gate_replay_tag     (gate_replay_tag),
    .gate_replay_armed   (gate_replay_armed),
    .gate_replay_mismatch(gate_replay_mismatch),
    .gate_rec_retire     (gate_rec_retire),
    .rec_valid           (rec_valid),
    .rec_done            (rec_done),
    .rec_addr            (rec_addr),
    .rec_size            (rec_size),
    .rec_write           (rec_write),
    .rec_wdata           (rec_wdata),
    .rec_priv            (rec_priv),
    .rec_rdata           (rec_rdata),
    .rec_err             (rec_err),
    .rec_tag             (rec_tag),
    .rec_double_now      (rec_double_now),
    .reg_req_valid       (reg_req_valid),
    .reg_req_ready       (reg_req_ready),
    .reg_req_addr        (reg_req_addr),
    .reg_req_write       (reg_req_write),
    .reg_req_wdata       (reg_req_wdata),
    .reg_rsp_valid       (reg_rsp_valid),
    .reg_rsp_rdata       (reg_rsp_rdata),
    .reg_rsp_err         (reg_rsp_err),
    .mst_req_valid       (mst_req_valid),
    .mst_req_ready       (mst_req_ready),
    .mst_req_blocked     (mst_req_blocked),
    .mst_req_addr        (mst_req_addr),
    .mst_req_size        (mst_req_size),
    .mst_req_write       (mst_req_write),
    .mst_req_wdata       (mst_req_wdata),
    .mst_req_priv        (mst_req_priv),
    .mst_rsp_valid       (mst_rsp_valid),
    .mst_rsp_rdata       (mst_rsp_rdata),
    .mst_rsp_err         (mst_rsp_err),
    .gate_timeout        (gate_timeout),
    .gate_timeout_addr   (gate_timeout_addr),
    .bus_target_q        (bus_target_q),
    .bus_timer_q         (bus_timer_q)
);
