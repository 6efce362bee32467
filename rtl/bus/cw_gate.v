module cw_gate (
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
    gate_ckpt_req,
    gate_ckpt_done,
    gate_ckpt_tag,
    gate_replay_arm,
    gate_replay_tag,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_ckpt_wait,
    gate_wait_split,
    gate_wait_due,
    gate_ckpt_taken,
    gate_rsp_busy,
    gate_dev_parked,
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
    rec_single,
    rec_double,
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
    mst_req_addr,
    mst_req_size,
    mst_req_write,
    mst_req_wdata,
    mst_req_priv,
    mst_req_blocked,
    mst_stale,
    mst_rsp_valid,
    mst_rsp_rdata,
    mst_rsp_err,
    gate_timeout,
    gate_timeout_addr
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  parameter TAG_W = 8;

  localparam TIMER_W = CW_REG_DATA_W;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_COMPARE = CW_ALARM_LATENCY;

  // core side states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_BUSY = 3'd2;
  localparam [STATE_W-1:0] ST_REPLAY = 3'd3;
  localparam [STATE_W-1:0] ST_DROP = 3'd4;

  // bus side targets
  localparam TARGET_W = 2;
  localparam [TARGET_W-1:0] TGT_NONE = 2'd0;
  localparam [TARGET_W-1:0] TGT_REG = 2'd1;
  localparam [TARGET_W-1:0] TGT_MST = 2'd2;
  localparam [TARGET_W-1:0] TGT_ERR = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire [TIMER_W-1:0] cfg_bus_timeout;
  input wire cfg_split;

  // comparator and rollback control
  input wire cmp_armed;
  input wire cmp_alarm;
  input wire gate_drop;

  // main core device port
  input wire dev_req_valid;
  input wire [CW_ADDR_W-1:0] dev_req_addr;
  input wire [CW_SIZE_W-1:0] dev_req_size;
  input wire dev_req_write;
  input wire [CW_XLEN-1:0] dev_req_wdata;
  input wire dev_req_priv;
  output reg dev_rsp_valid;
  output reg [CW_XLEN-1:0] dev_rsp_rdata;
  output reg dev_rsp_err;

  // checkpoint hook
  output wire gate_ckpt_req;
  input wire gate_ckpt_done;
  input wire [TAG_W-1:0] gate_ckpt_tag;

  // replay from the record
  input wire gate_replay_arm;
  input wire [TAG_W-1:0] gate_replay_tag;
  output wire gate_replay_armed;
  output wire gate_replay_mismatch;

  // rollback status
  output wire gate_ckpt_wait;
  output wire gate_dev_parked;

  // registered terms of the response wait, which the parent completes with the live inputs
  output wire gate_wait_split;
  output wire gate_wait_due;
  output wire gate_ckpt_taken;
  output wire gate_rsp_busy;
  input wire gate_rec_retire;

  // record read port, decoded in the same cycle, and each word's check flags one cycle later
  output wire rec_valid;
  output wire rec_done;
  output wire [CW_ADDR_W-1:0] rec_addr;
  output wire [CW_SIZE_W-1:0] rec_size;
  output wire rec_write;
  output wire [CW_XLEN-1:0] rec_wdata;
  output wire rec_priv;
  output wire [CW_XLEN-1:0] rec_rdata;
  output wire rec_err;
  output wire [TAG_W-1:0] rec_tag;
  output wire [CW_REC_WORDS-1:0] rec_single;
  output wire [CW_REC_WORDS-1:0] rec_double;

  // register block
  output reg reg_req_valid;
  input wire reg_req_ready;
  output reg [CW_REG_OFFSET_W-1:0] reg_req_addr;
  output reg reg_req_write;
  output reg [CW_REG_DATA_W-1:0] reg_req_wdata;
  input wire reg_rsp_valid;
  input wire [CW_REG_DATA_W-1:0] reg_rsp_rdata;
  input wire reg_rsp_err;

  // axi master port
  output reg mst_req_valid;
  input wire mst_req_ready;
  output reg [CW_ADDR_W-1:0] mst_req_addr;
  output reg [CW_SIZE_W-1:0] mst_req_size;
  output reg mst_req_write;
  output reg [CW_XLEN-1:0] mst_req_wdata;
  output reg mst_req_priv;
  input wire mst_req_blocked;
  output wire mst_stale;
  input wire mst_rsp_valid;
  input wire [CW_XLEN-1:0] mst_rsp_rdata;
  input wire mst_rsp_err;

  // fault report
  output reg gate_timeout;
  output reg [CW_ADDR_W-1:0] gate_timeout_addr;

  reg [STATE_W-1:0] gate_state_q;
  reg [WAIT_W-1:0] gate_wait_q;
  reg gate_split_q;
  reg gate_ckpt_ok_q;
  reg [TAG_W-1:0] gate_tag_q;

  // request as first presented
  reg [CW_ADDR_W-1:0] gate_addr_q;
  reg [CW_SIZE_W-1:0] gate_size_q;
  reg gate_write_q;
  reg [CW_XLEN-1:0] gate_wdata_q;
  reg gate_priv_q;

  reg [TARGET_W-1:0] bus_target_q;
  reg [CW_ADDR_W-1:0] bus_addr_q;
  reg [TIMER_W-1:0] bus_timer_q;
  reg bus_stale_q;

  wire gate_new_req;
  wire gate_drop_now;
  wire gate_cmp_ok;
  wire gate_ckpt_ready;
  wire gate_bus_free;
  wire gate_commit;
  wire gate_replay_match;
  wire [CW_REC_WORDS-1:0] rec_double_now;
  wire gate_rec_uncorr;
  wire gate_rec_answer;
  wire gate_to_replay;
  wire gate_to_issue;
  wire gate_in_regs;
  wire gate_reg_ok;
  wire [TARGET_W-1:0] gate_target;

  wire bus_reg_done;
  wire bus_mst_done;
  wire bus_err_done;
  wire bus_held;
  wire bus_refused;
  wire bus_expire;
  wire bus_unsent;
  wire bus_done;
  wire [CW_XLEN-1:0] bus_rdata;
  wire bus_err;
  wire [CW_XLEN-1:0] bus_reg_lanes;

  // presentation and compare wait
  assign gate_new_req = (gate_state_q == ST_IDLE) && dev_req_valid && !dev_rsp_valid;
  // the checkpoint is requested in the presentation cycle, so its tap can follow in the next one
  assign gate_ckpt_req = gate_new_req;
  // while the comparator is not armed its alarm covers nothing, so a lockstep request waits
  assign gate_drop_now = gate_drop || (!cfg_split && cmp_alarm);
  assign gate_cmp_ok = gate_split_q || ((gate_wait_q == WAIT_COMPARE) && cmp_armed);
  assign gate_ckpt_ready = (CW_HAS_ROLLBACK == 0) || gate_ckpt_ok_q || gate_ckpt_done;
  assign gate_bus_free = (bus_target_q == TGT_NONE);

  // a replayed access does not wait for the bus, because its original may still be outstanding
  assign gate_commit = (gate_state_q == ST_WAIT) && dev_req_valid && !gate_drop_now &&
      gate_cmp_ok && gate_ckpt_ready && (gate_bus_free || gate_replay_armed);
  assign gate_to_replay = gate_commit && gate_replay_armed && gate_replay_match;
  assign gate_to_issue = gate_commit && !gate_replay_armed;

  // a compared access that only waits for its checkpoint, and one the core holds without answer
  assign gate_ckpt_wait = (gate_state_q == ST_WAIT) && dev_req_valid && !gate_drop_now &&
      gate_cmp_ok && !gate_ckpt_ready;
  assign gate_dev_parked = dev_req_valid &&
      ((gate_state_q == ST_DROP) || (gate_state_q == ST_BUSY));

  // The response wait runs from the cycle an access has passed its compare and checkpoint wait
  // until its response is returned. It is completed in the parent from these registered terms,
  // because a path from the live inputs across the unit to the wait would leave the layout no
  // time for its port buffers.
  assign gate_wait_split = (gate_state_q == ST_WAIT) && gate_split_q;
  assign gate_wait_due = (gate_state_q == ST_WAIT) && (gate_wait_q == WAIT_COMPARE);
  assign gate_ckpt_taken = (CW_HAS_ROLLBACK == 0) || gate_ckpt_ok_q;
  assign gate_rsp_busy = (gate_state_q == ST_BUSY) || (gate_state_q == ST_REPLAY);

  // routing
  assign gate_in_regs = (gate_addr_q[CW_ADDR_W-1:CW_REG_OFFSET_W] ==
      CW_REGS_BASE[CW_ADDR_W-1:CW_REG_OFFSET_W]);
  assign gate_reg_ok = (gate_size_q == CW_SIZE_W32) && (gate_addr_q[1:0] == 2'b00);
  assign gate_target = gate_in_regs ? (gate_reg_ok ? TGT_REG : TGT_ERR) :
      (bus_stale_q ? TGT_ERR : TGT_MST);

  // core side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_state_q <= ST_IDLE;
      gate_wait_q <= {WAIT_W{1'b0}};
      gate_split_q <= 1'b0;
      gate_ckpt_ok_q <= 1'b0;
      gate_tag_q <= {TAG_W{1'b0}};
      gate_addr_q <= {CW_ADDR_W{1'b0}};
      gate_size_q <= {CW_SIZE_W{1'b0}};
      gate_write_q <= 1'b0;
      gate_wdata_q <= {CW_XLEN{1'b0}};
      gate_priv_q <= 1'b0;
    end else begin
      // latch the request when it is presented, because the compare that passes at the commit
      // covers that cycle only and a later change of the live request raises its own alarm
      if (gate_new_req) begin
        gate_addr_q  <= dev_req_addr;
        gate_size_q  <= dev_req_size;
        gate_write_q <= dev_req_write;
        gate_wdata_q <= dev_req_wdata;
        gate_priv_q  <= dev_req_priv;
      end

      case (gate_state_q)
        ST_IDLE: begin
          if (gate_new_req) begin
            gate_state_q <= gate_drop_now ? ST_DROP : ST_WAIT;
            gate_wait_q <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
            gate_split_q <= cfg_split;
            gate_ckpt_ok_q <= gate_ckpt_done;
            gate_tag_q <= gate_ckpt_tag;
          end
        end
        ST_WAIT: begin
          if (gate_wait_q != WAIT_COMPARE) begin
            gate_wait_q <= gate_wait_q + 1'b1;
          end
          if (gate_ckpt_done && !gate_ckpt_ok_q) begin
            gate_ckpt_ok_q <= 1'b1;
            gate_tag_q <= gate_ckpt_tag;
          end
          if (!dev_req_valid) begin
            gate_state_q <= ST_IDLE;
          end else if (gate_drop_now) begin
            gate_state_q <= ST_DROP;
          end else if (gate_to_issue) begin
            gate_state_q <= ST_BUSY;
          end else if (gate_to_replay) begin
            gate_state_q <= ST_REPLAY;
          end else if (gate_commit) begin
            gate_state_q <= ST_DROP;
          end
        end
        ST_BUSY: begin
          if (!dev_req_valid || bus_done) begin
            gate_state_q <= ST_IDLE;
          end
        end
        ST_REPLAY: begin
          if (!dev_req_valid || (rec_done && !gate_rec_uncorr)) begin
            gate_state_q <= ST_IDLE;
          end else if (gate_rec_uncorr) begin
            gate_state_q <= ST_DROP;
          end
        end
        default: begin
          if (!dev_req_valid) begin
            gate_state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // response to the core
  assign gate_rec_answer = (gate_state_q == ST_REPLAY) && dev_req_valid && rec_done &&
      !gate_rec_uncorr;
  assign bus_reg_lanes = bus_addr_q[2] ? {reg_rsp_rdata, {CW_REG_DATA_W{1'b0}}} :
      {{CW_REG_DATA_W{1'b0}}, reg_rsp_rdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_rsp_valid <= 1'b0;
      dev_rsp_rdata <= {CW_XLEN{1'b0}};
      dev_rsp_err   <= 1'b0;
    end else begin
      dev_rsp_valid <= 1'b0;
      dev_rsp_rdata <= {CW_XLEN{1'b0}};
      dev_rsp_err   <= 1'b0;
      if ((gate_state_q == ST_BUSY) && dev_req_valid && bus_done) begin
        dev_rsp_valid <= 1'b1;
        dev_rsp_rdata <= bus_rdata;
        dev_rsp_err   <= bus_err;
      end else if (gate_rec_answer) begin
        dev_rsp_valid <= 1'b1;
        dev_rsp_rdata <= rec_rdata;
        dev_rsp_err   <= rec_err;
      end
    end
  end

  // bus side
  assign bus_reg_done = (bus_target_q == TGT_REG) && reg_rsp_valid;
  assign bus_mst_done = (bus_target_q == TGT_MST) && mst_rsp_valid;
  assign bus_err_done = (bus_target_q == TGT_ERR);
  // The timer holds while the master's arbiter keeps the request back, because in split mode the
  // other core's use of the channel must not count. A quiesced master never takes the request, so
  // in the safe state the timer runs on.
  assign bus_held = mst_req_valid && !mst_req_ready && !gate_drop;
  // In split mode a channel held by the other core's timed-out transfer would hold this request,
  // and its timer, without end. The request is withdrawn untaken and answered with an error.
  assign bus_refused = (bus_target_q == TGT_MST) && bus_held && mst_req_blocked;
  assign bus_expire = (bus_target_q == TGT_MST) && !mst_rsp_valid && !bus_held &&
      (bus_timer_q == {TIMER_W{1'b0}});
  assign bus_unsent = gate_drop && mst_req_valid && !mst_req_ready;
  assign bus_done = bus_reg_done || bus_mst_done || bus_err_done || bus_refused || bus_expire;
  assign bus_rdata = bus_reg_done ? bus_reg_lanes :
      (bus_mst_done ? mst_rsp_rdata : {CW_XLEN{1'b0}});
  assign bus_err = bus_reg_done ? reg_rsp_err : (bus_mst_done ? mst_rsp_err : 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_target_q <= TGT_NONE;
      bus_addr_q <= {CW_ADDR_W{1'b0}};
      bus_timer_q <= {TIMER_W{1'b0}};
      bus_stale_q <= 1'b0;
      reg_req_valid <= 1'b0;
      reg_req_addr <= {CW_REG_OFFSET_W{1'b0}};
      reg_req_write <= 1'b0;
      reg_req_wdata <= {CW_REG_DATA_W{1'b0}};
      mst_req_valid <= 1'b0;
      mst_req_addr <= {CW_ADDR_W{1'b0}};
      mst_req_size <= {CW_SIZE_W{1'b0}};
      mst_req_write <= 1'b0;
      mst_req_wdata <= {CW_XLEN{1'b0}};
      mst_req_priv <= 1'b0;
      gate_timeout <= 1'b0;
      gate_timeout_addr <= {CW_ADDR_W{1'b0}};
    end else begin
      gate_timeout <= 1'b0;

      if (reg_req_valid && reg_req_ready) begin
        reg_req_valid <= 1'b0;
      end
      if ((mst_req_valid && mst_req_ready) || bus_refused) begin
        mst_req_valid <= 1'b0;
      end

      // issue
      if (gate_to_issue) begin
        bus_target_q <= gate_target;
        bus_addr_q   <= gate_addr_q;
        bus_timer_q  <= cfg_bus_timeout;
        if (gate_target == TGT_REG) begin
          reg_req_valid <= 1'b1;
          reg_req_addr  <= gate_addr_q[CW_REG_OFFSET_W-1:0];
          reg_req_write <= gate_write_q;
          reg_req_wdata <= gate_wdata_q[CW_REG_DATA_W-1:0];
        end
        if (gate_target == TGT_MST) begin
          mst_req_valid <= 1'b1;
          mst_req_addr  <= gate_addr_q;
          mst_req_size  <= gate_size_q;
          mst_req_write <= gate_write_q;
          mst_req_wdata <= gate_wdata_q;
          mst_req_priv  <= gate_priv_q;
        end
      end else if (bus_done) begin
        bus_target_q <= TGT_NONE;
      end else if ((bus_target_q == TGT_MST) && !bus_held) begin
        bus_timer_q <= bus_timer_q - 1'b1;
      end

      // a timeout leaves the axi transaction open until its response drains, but a request that the
      // quiesced master never took was not on the bus and its expiry is not reported
      if (bus_expire) begin
        bus_stale_q  <= 1'b1;
        gate_timeout <= !bus_unsent;
        if (!bus_unsent) begin
          gate_timeout_addr <= bus_addr_q;
        end
      end else if (bus_stale_q && mst_rsp_valid) begin
        bus_stale_q <= 1'b0;
      end
    end
  end

  assign mst_stale = bus_stale_q;

  // gate record and replay, where the arm, the match and the answer read the words of their cycle
  assign gate_rec_uncorr = |rec_double_now;

  generate
    if (CW_HAS_ROLLBACK != 0) begin : g_record
      reg replay_armed_q;
      reg replay_mismatch_q;
      reg [CW_REC_WORDS-1:0] rec_single_q;
      reg [CW_REC_WORDS-1:0] rec_double_q;

      wire [CW_REC_WORDS-1:0] rec_single_now;
      wire replay_hit;

      cw_gate_rec #(
          .TAG_W(TAG_W)
      ) u_rec (
          .clk(clk),
          .rst_n(rst_n),
          .rec_commit(gate_to_issue),
          .rec_commit_addr(gate_addr_q),
          .rec_commit_size(gate_size_q),
          .rec_commit_write(gate_write_q),
          .rec_commit_wdata(gate_wdata_q),
          .rec_commit_priv(gate_priv_q),
          .rec_commit_tag(gate_ckpt_ok_q ? gate_tag_q : gate_ckpt_tag),
          .rec_retire(gate_rec_retire),
          .rec_resp(bus_done),
          .rec_resp_rdata(bus_rdata),
          .rec_resp_err(bus_err),
          .rec_valid(rec_valid),
          .rec_done(rec_done),
          .rec_addr(rec_addr),
          .rec_size(rec_size),
          .rec_write(rec_write),
          .rec_wdata(rec_wdata),
          .rec_priv(rec_priv),
          .rec_rdata(rec_rdata),
          .rec_err(rec_err),
          .rec_tag(rec_tag),
          .rec_single(rec_single_now),
          .rec_double(rec_double_now)
      );

      assign replay_hit = rec_valid && (rec_tag == gate_replay_tag);

      // write data is compared for stores only
      assign gate_replay_match = rec_valid && !gate_rec_uncorr && (rec_addr == gate_addr_q) &&
          (rec_size == gate_size_q) && (rec_write == gate_write_q) &&
          (rec_priv == gate_priv_q) && (!gate_write_q || (rec_wdata == gate_wdata_q));
      assign gate_replay_armed = replay_armed_q;

      // An uncorrectable request word at the arm leaves presence or tag in doubt, so it escalates
      // at once. The other words count only for a record that is armed.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          replay_armed_q <= 1'b0;
          replay_mismatch_q <= 1'b0;
        end else begin
          replay_mismatch_q <= 1'b0;
          if (gate_replay_arm) begin
            replay_armed_q <= replay_hit;
            replay_mismatch_q <= rec_double_now[CW_REC_REQ] || (replay_hit && gate_rec_uncorr);
          end else if (gate_commit && replay_armed_q) begin
            replay_armed_q <= 1'b0;
            replay_mismatch_q <= !gate_replay_match;
          end else if ((gate_state_q == ST_REPLAY) && dev_req_valid && gate_rec_uncorr) begin
            replay_mismatch_q <= 1'b1;
          end
        end
      end

      // check flags for the rollback controller, which knows in which cycles the record was read
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_single_q <= {CW_REC_WORDS{1'b0}};
          rec_double_q <= {CW_REC_WORDS{1'b0}};
        end else begin
          rec_single_q <= rec_single_now;
          rec_double_q <= rec_double_now;
        end
      end

      assign gate_replay_mismatch = replay_mismatch_q;
      assign rec_single = rec_single_q;
      assign rec_double = rec_double_q;
    end else begin : g_no_record
      assign rec_valid = 1'b0;
      assign rec_done = 1'b0;
      assign rec_addr = {CW_ADDR_W{1'b0}};
      assign rec_size = {CW_SIZE_W{1'b0}};
      assign rec_write = 1'b0;
      assign rec_wdata = {CW_XLEN{1'b0}};
      assign rec_priv = 1'b0;
      assign rec_rdata = {CW_XLEN{1'b0}};
      assign rec_err = 1'b0;
      assign rec_tag = {TAG_W{1'b0}};
      assign rec_single = {CW_REC_WORDS{1'b0}};
      assign rec_double = {CW_REC_WORDS{1'b0}};
      assign rec_double_now = {CW_REC_WORDS{1'b0}};
      assign gate_replay_match = 1'b0;
      assign gate_replay_armed = 1'b0;
      assign gate_replay_mismatch = 1'b0;

      wire unused_replay;
      assign unused_replay = ^{gate_replay_arm, gate_replay_tag, gate_tag_q, gate_rec_retire};
    end
  endgenerate

endmodule
