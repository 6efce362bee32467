module cw_gate_formal (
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
    gate_ckpt_done,
    gate_ckpt_tag,
    gate_replay_arm,
    gate_replay_tag,
    gate_rec_retire,
    fault_sel,
    reg_req_ready,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_rsp_err,
    mst_req_ready,
    mst_req_blocked,
    mst_rsp_valid,
    mst_rsp_rdata,
    mst_rsp_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TIMEOUT_MAX = 5;
  parameter PROOF = 0;
  parameter CORE_HOLDS = 1;
  parameter FAULTS = 0;
  parameter RECORD_PART = 1;

  localparam PROOF_SAFETY = 0;
  localparam PROOF_PROGRESS = 1;
  localparam PROOF_REPORT = 2;
  localparam PROOF_RECORD = 3;
  localparam PROOF_CODE = 4;
  localparam PART_STORED = 0;
  localparam PART_REPLAY = 1;
  localparam PART_CODE = 2;
  localparam PART_ANSWER = 3;
  localparam TAG_W = 2;
  localparam FAULT_W = 8;
  localparam TIMER_W = 32;
  localparam REG_DATA_W = 32;
  localparam AGE_W = 5;
  localparam LEFT_W = 3;
  localparam [AGE_W-1:0] AGE_TOP = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] COMPARE_AGE = CW_ALARM_LATENCY;
  localparam CKPT_MAX = 3;
  // gate state of an access answered from the record
  localparam [2:0] GATE_REPLAY = 3'd3;
  // bus target of an axi transaction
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
  input wire gate_ckpt_done;
  input wire [TAG_W-1:0] gate_ckpt_tag;
  input wire gate_replay_arm;
  input wire [TAG_W-1:0] gate_replay_tag;
  input wire gate_rec_retire;
  // the stored record bit that cw_gate_faults.tcl flips in cover_record, and the flipped
  // codeword bit of the code proof
  input wire [FAULT_W-1:0] fault_sel;
  input wire reg_req_ready;
  input wire reg_rsp_valid;
  input wire [REG_DATA_W-1:0] reg_rsp_rdata;
  input wire reg_rsp_err;
  input wire mst_req_ready;
  input wire mst_req_blocked;
  input wire mst_rsp_valid;
  input wire [CW_XLEN-1:0] mst_rsp_rdata;
  input wire mst_rsp_err;

  wire dev_rsp_valid;
  wire [CW_XLEN-1:0] dev_rsp_rdata;
  wire dev_rsp_err;
  wire gate_ckpt_req;
  wire reg_req_valid;
  wire [CW_REG_OFFSET_W-1:0] reg_req_addr;
  wire reg_req_write;
  wire [REG_DATA_W-1:0] reg_req_wdata;
  wire mst_req_valid;
  wire [CW_ADDR_W-1:0] mst_req_addr;
  wire [CW_SIZE_W-1:0] mst_req_size;
  wire mst_req_write;
  wire [CW_XLEN-1:0] mst_req_wdata;
  wire mst_req_priv;
  wire mst_stale;
  wire gate_timeout;
  wire [CW_ADDR_W-1:0] gate_timeout_addr;
  wire gate_replay_armed;
  wire gate_replay_mismatch;
  wire rec_valid;
  wire rec_done;
  wire [CW_ADDR_W-1:0] rec_addr;
  wire [CW_SIZE_W-1:0] rec_size;
  wire rec_write;
  wire [CW_XLEN-1:0] rec_wdata;
  wire rec_priv;
  wire [CW_XLEN-1:0] rec_rdata;
  wire rec_err;
  wire [TAG_W-1:0] rec_tag;
  wire [CW_REC_WORDS-1:0] rec_single;
  wire [CW_REC_WORDS-1:0] rec_double;

  cw_gate #(
      .TAG_W(TAG_W)
  ) u_gate (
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
      .gate_ckpt_req       (gate_ckpt_req),
      .gate_ckpt_done      (gate_ckpt_done),
      .gate_ckpt_tag       (gate_ckpt_tag),
      .gate_replay_arm     (gate_replay_arm),
      .gate_replay_tag     (gate_replay_tag),
      .gate_replay_armed   (gate_replay_armed),
      .gate_replay_mismatch(gate_replay_mismatch),
      .gate_ckpt_wait      (),
      .gate_wait_split     (),
      .gate_wait_due       (),
      .gate_ckpt_taken     (),
      .gate_rsp_busy       (),
      .gate_dev_parked     (),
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
      .rec_single          (rec_single),
      .rec_double          (rec_double),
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
      .mst_req_addr        (mst_req_addr),
      .mst_req_size        (mst_req_size),
      .mst_req_write       (mst_req_write),
      .mst_req_wdata       (mst_req_wdata),
      .mst_req_priv        (mst_req_priv),
      .mst_req_blocked     (mst_req_blocked),
      .mst_stale           (mst_stale),
      .mst_rsp_valid       (mst_rsp_valid),
      .mst_rsp_rdata       (mst_rsp_rdata),
      .mst_rsp_err         (mst_rsp_err),
      .gate_timeout        (gate_timeout),
      .gate_timeout_addr   (gate_timeout_addr)
  );

  // formal start
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // presentation of one access
  reg present_q;
  reg [AGE_W-1:0] age_q;
  reg [PAYLOAD_W-1:0] payload_q;
  reg [PAYLOAD_W-1:0] first_q;
  reg alarm_early_q;
  reg alarm_compare_q;
  reg ckpt_pending_q;
  reg ckpt_valid_q;
  reg commit_seen_q;
  reg compared_q;
  reg validated_q;
  reg dropped_q;
  reg issued_q;
  reg answered_q;
  reg second_q;
  reg [LEFT_W-1:0] timeout_q;
  reg [LEFT_W-1:0] timeout_max_q;

  wire [PAYLOAD_W-1:0] payload = {
    dev_req_addr, dev_req_size, dev_req_write, dev_req_wdata, dev_req_priv
  };
  wire [PAYLOAD_W-1:0] first = present_q ? first_q : payload;
  wire [CW_ADDR_W-1:0] first_addr = first_q[PAYLOAD_W-1-:CW_ADDR_W];
  wire [CW_SIZE_W-1:0] first_size = first_q[CW_XLEN+2+:CW_SIZE_W];
  wire first_write = first_q[CW_XLEN+1];
  wire [CW_XLEN-1:0] first_wdata = first_q[1+:CW_XLEN];
  wire first_in_regs = (first_addr[CW_ADDR_W-1:CW_REG_OFFSET_W] ==
      CW_REGS_BASE[CW_ADDR_W-1:CW_REG_OFFSET_W]);
  wire first_reg_ok = (first_size == CW_SIZE_W32) && (first_addr[1:0] == 2'b00);

  wire live = dev_req_valid && present_q;
  wire [AGE_W-1:0] age = present_q ? age_q : {AGE_W{1'b0}};
  wire alarm = gate_drop || (!cfg_split && cmp_alarm);
  wire in_compare = (age >= COMPARE_AGE);
  wire alarm_early = (present_q && alarm_early_q) || (alarm && !in_compare);
  wire alarm_compare = (present_q && alarm_compare_q) || (alarm && in_compare);
  wire ckpt_pending = (live && ckpt_pending_q) || gate_ckpt_req;
  wire ckpt_valid = (present_q && ckpt_valid_q) || gate_ckpt_done;
  wire compared = dev_req_valid && in_compare && !alarm_compare;
  wire commit_ok = (compared || (cfg_split && dev_req_valid)) && !alarm_early &&
      (ckpt_valid || (CW_HAS_ROLLBACK == 0));
  wire commit_seen = present_q && commit_seen_q;

  // an access presented while the record is armed may be answered from it
  reg replay_seen_q;
  wire replay_seen = (present_q && replay_seen_q) || (dev_req_valid && gate_replay_armed);

  // progress bounds from the largest timeout in use
  wire [LEFT_W-1:0] timeout_max = (cfg_bus_timeout[LEFT_W-1:0] > timeout_max_q) ?
      cfg_bus_timeout[LEFT_W-1:0] : timeout_max_q;
  // an earlier axi transaction can wait one cycle for the master before its timer starts
  wire [AGE_W-1:0] bus_wait = {{(AGE_W - LEFT_W) {1'b0}}, timeout_max} + 1'b1;
  wire [AGE_W-1:0] issue_limit = ((bus_wait > COMPARE_AGE) ? bus_wait : COMPARE_AGE) + 2;
  wire [AGE_W-1:0] answer_limit = issue_limit + ((timeout_max > 1) ? timeout_max : 1) + 3;
  // the original transaction of an armed record was issued before the access was presented
  wire [AGE_W-1:0] record_limit = ((timeout_max > 3) ? timeout_max : 3) + 4;

  // bus side transactions
  reg mst_hold_q;
  reg mst_open_q;
  reg mst_accepted_q;
  reg mst_owned_q;
  reg [LEFT_W-1:0] mst_left_q;
  reg mst_expired_q;
  reg mst_waited_q;
  reg [CW_ADDR_W-1:0] mst_addr_q;
  reg [PAYLOAD_W-1:0] mst_payload_q;
  reg reg_hold_q;
  reg reg_open_q;
  reg reg_accepted_q;
  reg reg_owned_q;
  reg reg_upper_q;
  reg [REG_PAYLOAD_W-1:0] reg_payload_q;

  wire mst_issue = mst_req_valid && !mst_hold_q;
  wire reg_issue = reg_req_valid && !reg_hold_q;
  wire issued = (present_q && issued_q) || mst_issue || reg_issue;
  wire mst_open = mst_open_q || mst_issue;
  // the timer holds while the master has not taken the request, except in the safe state
  wire mst_held = mst_req_valid && !mst_req_ready && !gate_drop;
  wire [LEFT_W-1:0] mst_left = mst_issue ? timeout_q : mst_left_q;
  wire mst_expired = mst_open_q && mst_expired_q;
  wire mst_on_time = !mst_expired;
  wire mst_last = mst_open && !mst_expired && !mst_held && (mst_left == {LEFT_W{1'b0}});
  // refused by the master behind the other core's timed-out transfer, so never taken
  wire mst_blocked = mst_open && !mst_expired && mst_held && mst_req_blocked;
  wire mst_owned = live && (mst_owned_q || mst_issue);
  wire reg_owned = live && (reg_owned_q || reg_issue);
  wire own_mst_rsp = mst_rsp_valid && mst_owned && mst_on_time;
  wire own_reg_rsp = reg_rsp_valid && reg_owned;
  wire [PAYLOAD_W-1:0] mst_payload = {
    mst_req_addr, mst_req_size, mst_req_write, mst_req_wdata, mst_req_priv
  };
  wire [REG_PAYLOAD_W-1:0] reg_payload = {reg_req_addr, reg_req_write, reg_req_wdata};
  wire [AGE_W-1:0] record_left = {{(AGE_W - LEFT_W) {1'b0}}, mst_left_q} + age;
  wire [AGE_W-1:0] record_most = {{(AGE_W - LEFT_W) {1'b0}}, timeout_max_q};

  // response owed to the core
  reg expect_q;
  reg expect_reg_q;
  reg [CW_XLEN-1:0] expect_rdata_q;
  reg expect_err_q;
  reg timeout_due_q;
  reg timeout_fired_q;
  reg blocked_q;
  reg blocked_due_q;
  reg blocked_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= 1'b0;
      age_q <= {AGE_W{1'b0}};
      payload_q <= {PAYLOAD_W{1'b0}};
      first_q <= {PAYLOAD_W{1'b0}};
      alarm_early_q <= 1'b0;
      alarm_compare_q <= 1'b0;
      ckpt_pending_q <= 1'b0;
      ckpt_valid_q <= 1'b0;
      commit_seen_q <= 1'b0;
      compared_q <= 1'b0;
      validated_q <= 1'b0;
      dropped_q <= 1'b0;
      issued_q <= 1'b0;
      answered_q <= 1'b0;
      second_q <= 1'b0;
      replay_seen_q <= 1'b0;
      timeout_q <= {LEFT_W{1'b0}};
      timeout_max_q <= {LEFT_W{1'b0}};
    end else begin
      present_q <= dev_req_valid && !dev_rsp_valid;
      age_q <= (age == AGE_TOP) ? AGE_TOP : age + 1'b1;
      payload_q <= payload;
      first_q <= first;
      alarm_early_q <= alarm_early;
      alarm_compare_q <= alarm_compare;
      ckpt_pending_q <= ckpt_pending && !gate_ckpt_done;
      ckpt_valid_q <= ckpt_valid;
      commit_seen_q <= commit_seen || commit_ok;
      compared_q <= compared;
      validated_q <= ckpt_valid;
      dropped_q <= alarm_early || alarm_compare;
      issued_q <= issued;
      answered_q <= dev_rsp_valid;
      second_q <= second_q || (dev_rsp_valid && issued);
      replay_seen_q <= replay_seen;
      timeout_q <= cfg_bus_timeout[LEFT_W-1:0];
      timeout_max_q <= timeout_max;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mst_hold_q <= 1'b0;
      mst_open_q <= 1'b0;
      mst_accepted_q <= 1'b0;
      mst_owned_q <= 1'b0;
      mst_left_q <= {LEFT_W{1'b0}};
      mst_expired_q <= 1'b0;
      mst_waited_q <= 1'b0;
      mst_addr_q <= {CW_ADDR_W{1'b0}};
      mst_payload_q <= {PAYLOAD_W{1'b0}};
      reg_hold_q <= 1'b0;
      reg_open_q <= 1'b0;
      reg_accepted_q <= 1'b0;
      reg_owned_q <= 1'b0;
      reg_upper_q <= 1'b0;
      reg_payload_q <= {REG_PAYLOAD_W{1'b0}};
    end else begin
      mst_hold_q <= mst_req_valid && !mst_req_ready && !mst_blocked;
      mst_open_q <= mst_open && !mst_rsp_valid && !mst_blocked;
      mst_accepted_q <= (mst_accepted_q || (mst_req_valid && mst_req_ready)) && !mst_rsp_valid;
      mst_owned_q <= mst_owned;
      mst_left_q <= ((mst_left == {LEFT_W{1'b0}}) || mst_held) ? mst_left : mst_left - 1'b1;
      mst_expired_q <= mst_open && (mst_expired || (mst_last && !mst_rsp_valid));
      mst_waited_q <= mst_held || (mst_waited_q && !mst_issue);
      mst_payload_q <= mst_payload;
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
      reg_payload_q <= reg_payload;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= 1'b0;
      expect_reg_q <= 1'b0;
      expect_rdata_q <= {CW_XLEN{1'b0}};
      expect_err_q <= 1'b0;
      timeout_due_q <= 1'b0;
      timeout_fired_q <= 1'b0;
      blocked_q <= 1'b0;
      blocked_due_q <= 1'b0;
      blocked_seen_q <= 1'b0;
    end else begin
      expect_q <= own_mst_rsp || own_reg_rsp;
      expect_reg_q <= own_reg_rsp;
      expect_rdata_q <= own_reg_rsp ?
          (reg_upper_q ? {reg_rsp_rdata, {REG_DATA_W{1'b0}}} : {{REG_DATA_W{1'b0}}, reg_rsp_rdata}) :
          mst_rsp_rdata;
      expect_err_q <= own_reg_rsp ? reg_rsp_err : mst_rsp_err;
      timeout_due_q <= mst_owned && mst_last && !mst_rsp_valid;
      timeout_fired_q <= mst_last && !mst_rsp_valid && !(gate_drop && mst_req_valid && !mst_req_ready);
      blocked_q <= mst_blocked;
      blocked_due_q <= mst_owned && mst_blocked;
      blocked_seen_q <= blocked_seen_q || mst_blocked;
    end
  end

  // record the bench expects, written at each commit that is not answered from the record
  wire gate_commit = u_gate.gate_commit;

  reg tag_ok_q;
  reg [TAG_W-1:0] tag_q;
  reg expect_armed_q;
  reg replay_commit_q;
  reg expect_mismatch_q;
  reg replay_q;
  reg mismatch_q;
  reg expect_replay_q;
  reg [CW_XLEN-1:0] expect_replay_rdata_q;
  reg expect_replay_err_q;
  reg fault_seen_q = 1'b0;
  reg [FAULT_W-1:0] fault_bit_q = {FAULT_W{1'b0}};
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

  // Lemmas on the stored record words. A check byte is the parity of its word, which the prover
  // cannot learn as clauses, so it is stated here for every word, and each word is stated equal
  // to the record of the model.
  localparam REC_WORD_W = 64;
  localparam REC_CHECK_W = 8;
  localparam REC_REQ_W = CW_ADDR_W + CW_SIZE_W + 2 + TAG_W + 1;

  wire stored_present;
  wire stored_empty;
  wire [CW_REC_WORDS-1:0] rec_single_now;
  wire stored_req_code_ok;
  wire stored_code_ok;
  wire stored_ok;

  // the record exists only with the rollback path
  generate
    if (CW_HAS_ROLLBACK != 0) begin : g_stored
      wire [REC_REQ_W-1:0] stored_req = u_gate.g_record.u_rec.rec_req_q;
      wire [REC_WORD_W-1:0] stored_wdata = u_gate.g_record.u_rec.rec_wdata_q;
      wire [REC_WORD_W-1:0] stored_rdata = u_gate.g_record.u_rec.rec_rdata_q;
      wire [1:0] stored_rsp = u_gate.g_record.u_rec.rec_rsp_q;
      wire [REC_CHECK_W-1:0] stored_req_check;
      wire [REC_CHECK_W-1:0] stored_wdata_check;
      wire [REC_CHECK_W-1:0] stored_rdata_check;
      wire [REC_CHECK_W-1:0] stored_rsp_check;

      cw_secded_enc #(
          .ADDR_W(2)
      ) u_code_req (
          .enc_data ({{(REC_WORD_W - REC_REQ_W) {1'b0}}, stored_req}),
          .enc_addr (2'd0),
          .enc_check(stored_req_check)
      );

      cw_secded_enc #(
          .ADDR_W(2)
      ) u_code_wdata (
          .enc_data (stored_wdata),
          .enc_addr (2'd1),
          .enc_check(stored_wdata_check)
      );

      cw_secded_enc #(
          .ADDR_W(2)
      ) u_code_rdata (
          .enc_data (stored_rdata),
          .enc_addr (2'd2),
          .enc_check(stored_rdata_check)
      );

      cw_secded_enc #(
          .ADDR_W(2)
      ) u_code_rsp (
          .enc_data ({{(REC_WORD_W - 2) {1'b0}}, stored_rsp}),
          .enc_addr (2'd3),
          .enc_check(stored_rsp_check)
      );

      assign rec_single_now = u_gate.g_record.rec_single_now;

      // presence is the valid bit of the request word, whose code holds with or without a record
      assign stored_present = stored_req[REC_REQ_W-1];
      assign stored_empty = (stored_req == {REC_REQ_W{1'b0}});
      assign stored_req_code_ok = (u_gate.g_record.u_rec.rec_req_check_q == stored_req_check);
      assign stored_code_ok = (u_gate.g_record.u_rec.rec_wdata_check_q == stored_wdata_check) &&
          (u_gate.g_record.u_rec.rec_rdata_check_q == stored_rdata_check) &&
          (u_gate.g_record.u_rec.rec_rsp_check_q == stored_rsp_check);
      assign stored_ok = (stored_req == {1'b1, ref_tag_q, ref_req_q[0], ref_req_q[CW_XLEN+1],
          ref_req_q[CW_XLEN+2+:CW_SIZE_W], ref_req_q[PAYLOAD_W-1-:CW_ADDR_W]}) &&
          (stored_wdata == ref_req_q[1+:CW_XLEN]) && (stored_rdata == ref_rdata_q) &&
          (stored_rsp == {ref_err_q, ref_done_q});
    end else begin : g_no_stored
      assign stored_present = 1'b0;
      assign stored_empty = 1'b1;
      assign rec_single_now = {CW_REC_WORDS{1'b0}};
      assign stored_req_code_ok = 1'b1;
      assign stored_code_ok = 1'b1;
      assign stored_ok = 1'b1;
    end
  endgenerate

  // the gate decodes the record in the cycle that uses it, so it sees the model's record at once
  wire [PAYLOAD_W-1:0] rec_req = {rec_addr, rec_size, rec_write, rec_wdata, rec_priv};
  wire [CW_REC_WORDS-1:0] rec_double_now = u_gate.rec_double_now;
  wire rec_uncorr = |rec_double_now;
  wire arm_hit = rec_valid && (rec_tag == gate_replay_tag);
  wire arm_uncorr = rec_double_now[CW_REC_REQ] || (arm_hit && rec_uncorr);
  wire view_write = ref_req_q[CW_XLEN+1];
  wire view_match = (ref_req_q[PAYLOAD_W-1:CW_XLEN+1] == first[PAYLOAD_W-1:CW_XLEN+1]) &&
      (ref_req_q[0] == first[0]) && (!view_write || (ref_req_q[CW_XLEN:1] == first[CW_XLEN:1]));

  // replay from the record as the specification states it

  wire replay_commit = gate_commit && expect_armed_q;
  wire replay = present_q && replay_q;
  wire mismatch = present_q && mismatch_q;
  wire record_wait = live && replay_seen && !alarm_early && !alarm_compare && !mismatch &&
      !dev_rsp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_armed_q <= 1'b0;
      replay_commit_q <= 1'b0;
      expect_mismatch_q <= 1'b0;
      replay_q <= 1'b0;
      mismatch_q <= 1'b0;
      expect_replay_q <= 1'b0;
      expect_replay_rdata_q <= {CW_XLEN{1'b0}};
      expect_replay_err_q <= 1'b0;
    end else begin
      if (gate_replay_arm) begin
        expect_armed_q <= arm_hit;
      end else if (replay_commit) begin
        expect_armed_q <= 1'b0;
      end
      replay_commit_q <= replay_commit;
      expect_mismatch_q <= (gate_replay_arm && arm_uncorr) ||
          (replay_commit && (!view_match || !ref_present_q || rec_uncorr)) ||
          (!gate_replay_arm && replay && dev_req_valid && !dev_rsp_valid && rec_uncorr);
      replay_q <= (replay && !(dev_req_valid && rec_uncorr)) ||
          (replay_commit && view_match && ref_present_q && !rec_uncorr);
      mismatch_q <= mismatch || (replay_commit && (!view_match || !ref_present_q || rec_uncorr));
      expect_replay_q <= replay && dev_req_valid && !dev_rsp_valid && ref_done_q && !rec_uncorr;
      expect_replay_rdata_q <= ref_rdata_q;
      expect_replay_err_q <= ref_err_q;
    end
  end

  // neither flop is reset, so a flip can also land during a reset and the mode is seen across it
  reg split_last_q = 1'b0;
  reg run_last_q = 1'b0;

  always @(posedge clk) begin
    fault_seen_q <= fault_seen_q || (fault_sel != {FAULT_W{1'b0}});
    if (fault_sel != {FAULT_W{1'b0}}) begin
      fault_bit_q <= fault_sel;
    end
    split_last_q <= cfg_split;
    run_last_q   <= rst_n;
  end

  // environment
  always @* begin
    if (init_q) begin
      u_start_in_reset : assume (!rst_n);
    end
    u_timeout_small : assume (cfg_bus_timeout <= TIMEOUT_MAX);
    if (rst_n) begin
      u_core_holds :
      assume (!(present_q && dev_req_valid) || (payload == payload_q) || (CORE_HOLDS == 0));
      u_ckpt_answers : assume (!gate_ckpt_done || ckpt_pending);
      u_mst_rsp_open : assume (!mst_rsp_valid || mst_accepted_q);
      u_reg_rsp_open : assume (!reg_rsp_valid || reg_accepted_q);
      // the master refuses only a waiting request, and only in split mode, where the other
      // core's gate can time out
      u_blocked_waiting :
      assume (!mst_req_blocked || (mst_req_valid && !mst_req_ready && cfg_split));
      u_split_fixed :
      assume (!run_last_q || (cfg_split == split_last_q) ||
          (!dev_req_valid && !present_q && !mst_open_q && !reg_open_q));
      u_arm_halted : assume (!gate_replay_arm || (!dev_req_valid && !present_q && !cfg_split));
      u_retire_after :
      assume (!gate_rec_retire ||
          (!commit_seen && !gate_replay_arm && !gate_replay_armed && !cfg_split));
    end
    u_one_fault :
    assume ((fault_sel == {FAULT_W{1'b0}}) || (!fault_seen_q && (FAULTS != 0)) ||
        (PROOF == PROOF_CODE));
    // the stored-word lemmas, proved in their own tasks, are assumed by the replay properties
    if (rst_n && (PROOF == PROOF_RECORD) && (RECORD_PART == PART_REPLAY) && (FAULTS == 0)) begin
      u_rec_stored_present : assume (stored_present == ref_present_q);
      u_rec_stored : assume (!ref_present_q || stored_ok);
      u_rec_stored_empty : assume (ref_present_q || stored_empty);
      u_rec_stored_code : assume (stored_req_code_ok && (!stored_present || stored_code_ok));
    end
    // The record bound cuts the record out at its stored words, and the record task's results
    // take its place.
    if (rst_n && (PROOF == PROOF_RECORD) && (RECORD_PART == PART_ANSWER)) begin
      u_rec_view :
      assume (!ref_present_q || rec_uncorr || (rec_valid && (rec_req == ref_req_q) &&
          (rec_tag == ref_tag_q) && (rec_done == ref_done_q) && (!ref_done_q ||
          ((rec_rdata == ref_rdata_q) && (rec_err == ref_err_q)))));
      u_rec_absent : assume (ref_present_q || !rec_valid);
      u_rec_done_valid : assume (!rec_done || rec_valid);
      u_rec_double : assume (!rec_uncorr);
      u_replay_armed : assume (gate_replay_armed == expect_armed_q);
    end
    if (rst_n && (PROOF == PROOF_PROGRESS)) begin
      u_no_arm : assume (!gate_replay_arm);
    end
    if (rst_n && ((PROOF == PROOF_PROGRESS) ||
        ((PROOF == PROOF_RECORD) && (RECORD_PART == PART_ANSWER)))) begin
      u_armed : assume (cmp_armed || cfg_split);
      u_ckpt_bound : assume (!(ckpt_pending && (age > CKPT_MAX) && !gate_ckpt_done));
      u_reg_ready_bound : assume (!reg_hold_q || reg_req_ready);
      u_mst_ready_bound : assume (!mst_hold_q || mst_req_ready || gate_drop);
      u_reg_rsp_next : assume (!reg_accepted_q || reg_rsp_valid);
    end
  end

  // properties
  always @* begin
    if (!rst_n) begin
      a_reset_quiet : assert (!mst_req_valid && !reg_req_valid && !dev_rsp_valid);
    end
    if (rst_n && (PROOF == PROOF_SAFETY)) begin
      a_mst_compared : assert (!mst_issue || compared_q || cfg_split);
      a_reg_compared : assert (!reg_issue || compared_q || cfg_split);
      a_issue_validated :
      assert (!(mst_issue || reg_issue) || validated_q || (CW_HAS_ROLLBACK == 0));
      a_dropped_not_issued : assert (!(mst_issue || reg_issue) || !dropped_q);

      a_mst_request : assert (!mst_issue || (!first_in_regs && (mst_payload == first_q)));
      a_reg_request :
      assert (!reg_issue || (first_in_regs && first_reg_ok &&
          (reg_payload == {first_addr[CW_REG_OFFSET_W-1:0], first_write,
          first_wdata[REG_DATA_W-1:0]})));
      a_mst_hold : assert (!mst_hold_q || (mst_req_valid && (mst_payload == mst_payload_q)));
      a_reg_hold : assert (!reg_hold_q || (reg_req_valid && (reg_payload == reg_payload_q)));

      a_mst_single : assert (!mst_issue || (!mst_open_q && !reg_open_q));
      a_reg_single : assert (!reg_issue || (!reg_open_q && (!mst_open_q || mst_expired)));

      a_rsp_presented : assert (!dev_rsp_valid || present_q);
      a_rsp_committed : assert (!dev_rsp_valid || commit_seen);
      a_rsp_source : assert (!dev_rsp_valid || expect_q || replay_seen || dev_rsp_err);
      a_rsp_error_data :
      assert (!dev_rsp_valid || expect_q || replay_seen || (dev_rsp_rdata == {CW_XLEN{1'b0}}));
      a_rsp_data :
      assert (!(dev_rsp_valid && expect_q) ||
          ((dev_rsp_rdata == expect_rdata_q) && (dev_rsp_err == expect_err_q)));
      a_rsp_kept : assert (!expect_q || dev_rsp_valid);
      a_timeout_answer : assert (!(timeout_due_q && present_q) || (dev_rsp_valid && dev_rsp_err));
      a_blocked_answer : assert (!(blocked_due_q && present_q) || (dev_rsp_valid && dev_rsp_err));
      a_blocked_withdrawn : assert (!blocked_q || !mst_req_valid);
      a_stale_model : assert (mst_stale == mst_expired);
      // helper: the gate's bus timer follows the model's while the transaction runs
      a_timer_model :
      assert (!(mst_open && !mst_expired) || ((u_gate.bus_target_q == TARGET_MST) &&
          (u_gate.bus_timer_q == {{(TIMER_W - LEFT_W) {1'b0}}, mst_left})));
    end
    if (rst_n && (PROOF == PROOF_REPORT)) begin
      a_timeout_report :
      assert ((gate_timeout == timeout_fired_q) &&
          (!gate_timeout || (gate_timeout_addr == mst_addr_q)));
    end
    if (rst_n && (PROOF == PROOF_PROGRESS)) begin
      a_issue_bound :
      assert (!(live && (age == issue_limit) && !alarm_early && !alarm_compare &&
          !issued && !dev_rsp_valid));
      a_answer_bound :
      assert (!(live && (age == answer_limit) && (issued || (!alarm_early && !alarm_compare))));
    end
    if (rst_n && (PROOF == PROOF_RECORD) && (RECORD_PART == PART_STORED)) begin
      a_rec_stored_present : assert (stored_present == ref_present_q);
      a_rec_stored : assert (!ref_present_q || stored_ok);
      a_rec_stored_empty : assert (ref_present_q || stored_empty);
    end
    if (rst_n && (PROOF == PROOF_RECORD) && (RECORD_PART == PART_CODE)) begin
      a_rec_stored_code : assert (stored_req_code_ok && (!stored_present || stored_code_ok));
    end
    if (rst_n && (PROOF == PROOF_RECORD) && (RECORD_PART == PART_ANSWER)) begin
      a_record_bound :
      assert (!(live && replay_seen && (age == record_limit) && !alarm_early && !alarm_compare &&
          !mismatch));
      // helpers: an open axi transaction ends within the largest timeout, and one the record
      // waits for was issued before the access was presented
      a_left_bound : assert (!mst_open_q || mst_expired_q || (mst_left_q <= timeout_max_q));
      a_record_left : assert (!(live && replay_seen && ref_mst_q) || (record_left <= record_most));
      a_record_open :
      assert (!(ref_present_q && !ref_done_q && !ref_issue_q) || ref_mst_q || ref_reg_q);
      a_record_state :
      assert (!(record_wait && (age >= COMPARE_AGE + 1)) || (u_gate.gate_state_q == GATE_REPLAY));
    end
    if (rst_n && (PROOF == PROOF_RECORD) && (RECORD_PART == PART_REPLAY)) begin
      a_rec_view :
      assert (!ref_present_q || rec_uncorr || (rec_valid && (rec_req == ref_req_q) &&
          (rec_tag == ref_tag_q) && (rec_done == ref_done_q) && (!ref_done_q ||
          ((rec_rdata == ref_rdata_q) && (rec_err == ref_err_q)))));
      a_rec_absent : assert (ref_present_q || !rec_valid);
      a_rec_done_valid : assert (!rec_done || rec_valid);
      a_rec_double : assert (!rec_uncorr && !(|rec_double));
      a_rec_single : assert (!(|rec_single) || fault_seen_q);
      a_replay_armed : assert (gate_replay_armed == expect_armed_q);
      a_replay_mismatch : assert (gate_replay_mismatch == expect_mismatch_q);
      a_replay_no_issue : assert (!(mst_issue || reg_issue) || !replay_commit_q);
      a_replay_answer :
      assert (!(dev_rsp_valid && replay) || (expect_replay_q &&
          (dev_rsp_rdata == expect_replay_rdata_q) && (dev_rsp_err == expect_replay_err_q)));
      a_replay_kept : assert (!expect_replay_q || dev_rsp_valid);
      a_replay_silent : assert (!(dev_rsp_valid && mismatch));
    end
  end

  // fault_sel value of the valid bit of the request word in cw_gate_faults.tcl
  localparam [FAULT_W-1:0] PRESENCE_FAULT = REC_REQ_W;

  // record code: any word with its index, and at most one of its 72 bits flipped
  localparam CODE_W = 72;

  wire [REC_CHECK_W-1:0] code_check;
  wire [CODE_W-1:0] code_flip = (fault_sel == {FAULT_W{1'b0}}) ? {CODE_W{1'b0}} :
      ({{(CODE_W - 1) {1'b0}}, 1'b1} << (fault_sel - 1'b1));
  wire [REC_WORD_W-1:0] code_data;
  wire code_single;
  wire code_double;

  cw_secded_enc #(
      .ADDR_W(2)
  ) u_code_enc (
      .enc_data (dev_req_wdata),
      .enc_addr (gate_replay_tag),
      .enc_check(code_check)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  cw_secded_dec #(
      .ADDR_W(2)
  ) u_code_dec (
      .dec_code({code_check, dev_req_wdata} ^ code_flip),
      .dec_addr(gate_replay_tag),
      .dec_data(code_data),
      .dec_single(code_single),
      .dec_double(code_double),
      .dec_syndrome()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @* begin
    if (PROOF == PROOF_CODE) begin
      u_code_one_bit : assume (fault_sel <= CODE_W);
      a_code_corrected :
      assert ((code_data == dev_req_wdata) && !code_double &&
          (code_single == (fault_sel != {FAULT_W{1'b0}})));
    end
  end

  // traffic_q is not reset, so a cover can see the cycle a reset lands in
  reg traffic_q = 1'b0;

  always @(posedge clk) begin
    traffic_q <= rst_n && (mst_open_q || reg_open_q);
  end

  // scenarios
  always @* begin
    if (rst_n) begin
      c_mst_issue : cover (mst_issue);
      c_reg_issue : cover (reg_issue);
      c_mst_data : cover (dev_rsp_valid && expect_q && !expect_reg_q && !dev_rsp_err);
      c_mst_error : cover (dev_rsp_valid && expect_q && !expect_reg_q && dev_rsp_err);
      c_reg_data : cover (dev_rsp_valid && expect_reg_q && !dev_rsp_err && reg_upper_q);
      c_size_error : cover (dev_rsp_valid && !expect_q && first_in_regs && !first_reg_ok);
      c_dropped : cover (present_q && alarm_early_q && alarm_compare_q && !dev_req_valid);
      c_alarm_after_commit : cover (dev_rsp_valid && expect_q && present_q && alarm_compare_q);
      c_timeout : cover (timeout_due_q && dev_rsp_valid);
      c_timeout_after_wait : cover (timeout_due_q && dev_rsp_valid && mst_waited_q);
      c_late_discarded : cover (mst_rsp_valid && mst_expired && !present_q);
      c_stale_error : cover (dev_rsp_valid && !expect_q && mst_expired && !first_in_regs);
      c_reg_beside_stale : cover (reg_issue && mst_expired);
      c_blocked : cover (blocked_due_q && dev_rsp_valid);
      c_blocked_at_issue : cover (mst_blocked && mst_issue && mst_owned);
      c_issue_after_blocked : cover (mst_issue && blocked_seen_q);
      c_withdrawn : cover (mst_open_q && !mst_owned && dev_req_valid && !present_q);
      c_back_to_back : cover (dev_req_valid && answered_q);
      c_second_issue : cover ((mst_issue || reg_issue) && second_q);
      c_split_issue : cover (mst_issue && cfg_split);
      c_split_reg_issue : cover (reg_issue && cfg_split && !compared_q);
    end
    c_reset_in_traffic : cover (!rst_n && traffic_q);
    // the progress bound has the master take a waiting request in the next cycle
    if (rst_n && (PROOF != PROOF_PROGRESS)) begin
      c_blocked_waiting : cover (mst_blocked && !mst_issue && mst_owned);
    end
    if (rst_n && (PROOF == PROOF_RECORD)) begin
      c_replay_data : cover (dev_rsp_valid && replay && !dev_rsp_err);
      c_replay_error : cover (dev_rsp_valid && replay && dev_rsp_err);
      c_replay_outstanding : cover (replay && dev_req_valid && !ref_done_q && mst_open_q);
      c_replay_mismatch : cover (gate_replay_mismatch && present_q);
      c_not_armed : cover (gate_replay_arm && ref_present_q && (ref_tag_q != gate_replay_tag));
      c_fault_corrected : cover (dev_rsp_valid && replay && (|rec_single));
      c_presence_kept :
      cover (dev_rsp_valid && replay && rec_single[CW_REC_REQ] && (fault_bit_q == PRESENCE_FAULT));
      c_presence_not_revived :
      cover (gate_replay_arm && !ref_present_q && rec_single_now[CW_REC_REQ] &&
          (fault_bit_q == PRESENCE_FAULT));
    end
  end

endmodule
