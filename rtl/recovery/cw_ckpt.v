module cw_ckpt (
    clk,
    rst_n,
    cfg_active,
    cfg_interval,
    cfg_boot_addr,
    alarm,
    gate_ckpt_req,
    undo_high,
    replay_high,
    horizon_req,
    core_ckpt_req,
    core_hold,
    core_tap_valid,
    core_tap_data,
    gate_ckpt_wait,
    vfy_valid,
    vfy_trap,
    vfy_rd,
    vfy_rd_we,
    vfy_rd_data,
    undo_head,
    replay_vpos,
    valid_pulse,
    valid_step,
    valid_undo,
    valid_replay,
    gate_ckpt_done,
    gate_ckpt_tag,
    rb_start,
    target_step,
    target_serial,
    target_undo,
    target_replay,
    rst_index,
    rst_code,
    rb_restore_done,
    stat_ckpt_valid,
    stat_ckpt_hold,
    vfy_late,
    fwd_tap,
    fwd_validate,
    fwd_drop,
    donor_tap_valid,
    donor_tap_data,
    donor_ret_valid,
    donor_ret_rd,
    donor_ret_rd_we,
    donor_ret_rd_data,
    fwd_undo,
    fwd_step,
    fwd_target_undo
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  `include "cw_regmap.vh"

  parameter UNDO_POS_W = CW_UNDO_POS_W;
  parameter REPLAY_POS_W = CW_REPLAY_POS_W;
  parameter WORDS = CW_ARCH_WORDS;
  parameter DATA_W = CW_XLEN;
  parameter TRIPLE = 1;

  localparam CFG_W = CW_REG_DATA_W;

  // the interval count saturates well above the largest interval
  localparam INTERVAL_W = 13;
  localparam [INTERVAL_W-1:0] INTERVAL_SAT = {INTERVAL_W{1'b1}};

  // validation in the fourth cycle after the tap
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_VALIDATE = 2'd3;

  // tap word of the step count
  localparam TAP_STEP_WORD = CW_ARCH_STEP - CW_ARCH_MODE + 1;

  // gate request states
  localparam GATE_W = 2;
  localparam [GATE_W-1:0] GATE_IDLE = 2'd0;
  localparam [GATE_W-1:0] GATE_BOUNDARY = 2'd1;
  localparam [GATE_W-1:0] GATE_VALIDATION = 2'd2;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire cfg_active;
  input wire [CFG_W-1:0] cfg_interval;
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;

  // causes
  input wire alarm;
  input wire gate_ckpt_req;
  input wire undo_high;
  input wire replay_high;
  input wire horizon_req;

  // main core boundary and state tap
  output wire core_ckpt_req;
  input wire core_hold;
  input wire core_tap_valid;
  input wire [CW_TAP_W-1:0] core_tap_data;
  input wire gate_ckpt_wait;

  // verified stream
  input wire vfy_valid;
  input wire vfy_trap;
  input wire [CW_REG_IDX_W-1:0] vfy_rd;
  input wire vfy_rd_we;
  input wire [CW_XLEN-1:0] vfy_rd_data;

  // log positions
  input wire [UNDO_POS_W-1:0] undo_head;
  input wire [REPLAY_POS_W-1:0] replay_vpos;

  // validation
  output wire valid_pulse;
  output wire [CW_STEP_W-1:0] valid_step;
  output wire [UNDO_POS_W-1:0] valid_undo;
  output wire [REPLAY_POS_W-1:0] valid_replay;

  // commit gate
  output wire gate_ckpt_done;
  output wire [CW_CKPT_TAG_W-1:0] gate_ckpt_tag;

  // rollback target and restore read
  input wire rb_start;
  output wire [CW_STEP_W-1:0] target_step;
  output wire [CW_CKPT_TAG_W-1:0] target_serial;
  output wire [UNDO_POS_W-1:0] target_undo;
  output wire [REPLAY_POS_W-1:0] target_replay;
  input wire [CW_ARCH_IDX_W-1:0] rst_index;
  output wire [CW_RESTORE_CODE_W-1:0] rst_code;
  input wire rb_restore_done;

  // status counters
  output wire stat_ckpt_valid;
  output wire stat_ckpt_hold;

  // forward recovery point from the donor
  input wire vfy_late;
  input wire fwd_tap;
  input wire fwd_validate;
  input wire fwd_drop;
  input wire donor_tap_valid;
  input wire [CW_TAP_W-1:0] donor_tap_data;
  input wire donor_ret_valid;
  input wire [CW_REG_IDX_W-1:0] donor_ret_rd;
  input wire donor_ret_rd_we;
  input wire [CW_XLEN-1:0] donor_ret_rd_data;
  input wire [UNDO_POS_W-1:0] fwd_undo;
  output wire [CW_STEP_W-1:0] fwd_step;
  output wire [UNDO_POS_W-1:0] fwd_target_undo;

  reg rb_active_q;
  reg req_held_q;
  reg req_sent_q;
  reg await_q;
  reg [AGE_W-1:0] await_age_q;
  reg [GATE_W-1:0] gate_state_q;
  reg gate_reuse_q;
  reg undo_high_q;
  reg replay_high_q;
  reg [INTERVAL_W-1:0] interval_count_q;
  reg interval_reach_q;
  reg interval_armed_q;
  reg [CW_CKPT_TAG_W-1:0] tap_serial_q;
  reg [CW_STEP_W-1:0] tap_step_q;
  reg [UNDO_POS_W-1:0] tap_undo_q;
  reg newest_q;
  reg [CW_STEP_W-1:0] target_step_q;
  reg [CW_CKPT_TAG_W-1:0] target_serial_q;
  reg [UNDO_POS_W-1:0] target_undo_q;
  reg [REPLAY_POS_W-1:0] target_replay_q;
  reg [CW_RESTORE_CODE_W-1:0] rst_code_q;

  wire validate;
  wire point_validate;
  wire point_pending;
  wire point_copy;
  wire [CW_STEP_W-1:0] point_step;
  wire [UNDO_POS_W-1:0] point_undo;
  wire core_tap_write;
  wire [CW_TAP_W-1:0] buffer_tap_data;
  wire [CW_REG_IDX_W-1:0] shadow_index;
  wire [CW_XLEN-1:0] shadow_data;
  wire [CW_STEP_W-1:0] tap_step;
  wire tap_taken;
  wire tap_reuse;
  wire tap_new;
  wire tap_write;
  wire gate_live;
  wire gate_pending;
  wire interval_due;
  wire retire;
  wire [INTERVAL_W-1:0] interval_count_next;
  wire cause;
  wire want;
  wire send;
  wire rst_is_gpr;
  wire rst_in_range;
  wire shadow_write;
  wire tap_buffer;
  wire [CW_RESTORE_CODE_W-1:0] shadow_code;
  wire [CW_RESTORE_CODE_W-1:0] csr_code;

  // validation
  assign validate = await_q && (await_age_q == AGE_VALIDATE) && !alarm && !rb_start;

  // boundary, a tap at the step count of the target reuses it
  assign tap_step = core_tap_data[TAP_STEP_WORD*CW_XLEN+:CW_XLEN];
  assign tap_taken = core_tap_valid && req_sent_q && !rb_start;
  assign tap_reuse = tap_taken && (tap_step == target_step_q);
  assign tap_new = tap_taken && !tap_reuse && !alarm;

  // causes
  assign gate_live = cfg_active && gate_ckpt_req && !rb_active_q && !rb_start;
  assign interval_due = interval_reach_q && interval_armed_q;
  assign cause = cfg_active && !rb_start &&
      (gate_live || (undo_high && !undo_high_q) || (replay_high && !replay_high_q) || horizon_req ||
       interval_due);

  // a cause that meets an outstanding request, up to its tap cycle, is served by that boundary,
  // and any other cause waits until no tap awaits validation
  // the request may go out in the validation cycle itself, because its tap then lands after the
  // buffers have swapped
  assign want = req_held_q || cause;
  assign send = want && !rb_start && !rb_active_q && !req_sent_q && (!await_q || validate);
  assign core_ckpt_req = send;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_active_q <= 1'b0;
      req_held_q <= 1'b0;
      req_sent_q <= 1'b0;
      await_q <= 1'b0;
      await_age_q <= {AGE_W{1'b0}};
      undo_high_q <= 1'b0;
      replay_high_q <= 1'b0;
    end else begin
      undo_high_q   <= undo_high;
      replay_high_q <= replay_high;

      // requests are held from the alarm until the restore has finished
      if (rb_start) begin
        rb_active_q <= 1'b1;
      end else if (rb_restore_done) begin
        rb_active_q <= 1'b0;
      end

      req_held_q <= want && !rb_start && !send && !req_sent_q;

      if (rb_start || tap_taken) begin
        req_sent_q <= 1'b0;
      end else if (send) begin
        req_sent_q <= 1'b1;
      end

      // awaiting validation, an alarm up to the validation cycle drops the tap
      if (rb_start) begin
        await_q <= 1'b0;
      end else if (tap_new) begin
        await_q <= 1'b1;
        await_age_q <= {AGE_W{1'b0}};
      end else if (await_q) begin
        await_q <= !alarm && (await_age_q != AGE_VALIDATE);
        await_age_q <= await_age_q + 1'b1;
      end
    end
  end

  // interval, counting verified retirements since the last validation
  assign retire = vfy_valid && !vfy_trap;
  assign interval_count_next = (rb_start || validate || point_validate) ? {INTERVAL_W{1'b0}} :
      interval_count_q + {{(INTERVAL_W - 1) {1'b0}}, retire && (interval_count_q != INTERVAL_SAT)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_count_q <= {INTERVAL_W{1'b0}};
      interval_reach_q <= 1'b0;
      interval_armed_q <= 1'b1;
    end else begin
      interval_count_q <= interval_count_next;
      interval_reach_q <= ({{(CFG_W - INTERVAL_W) {1'b0}}, interval_count_next} >= cfg_interval);
      if (rb_start || validate || point_validate) begin
        interval_armed_q <= 1'b1;
      end else if (interval_due) begin
        interval_armed_q <= 1'b0;
      end
    end
  end

  // gate request, answered at the validation of its boundary or the cycle after a reuse
  assign gate_pending = (gate_state_q == GATE_BOUNDARY) || gate_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_state_q <= GATE_IDLE;
      gate_reuse_q <= 1'b0;
    end else begin
      gate_reuse_q <= tap_reuse && gate_pending;
      if (rb_start) begin
        gate_state_q <= GATE_IDLE;
      end else if (tap_taken && gate_pending) begin
        gate_state_q <= tap_new ? GATE_VALIDATION : GATE_IDLE;
      end else if (gate_state_q == GATE_VALIDATION) begin
        if (!await_q || alarm || validate) begin
          gate_state_q <= GATE_IDLE;
        end
      end else if (gate_live) begin
        gate_state_q <= GATE_BOUNDARY;
      end
    end
  end

  assign gate_ckpt_done = cfg_active ? ((gate_reuse_q && !rb_start) ||
      (validate && (gate_state_q == GATE_VALIDATION))) : gate_ckpt_req;
  assign gate_ckpt_tag = validate ? tap_serial_q : target_serial_q;

  // every tap loads the inactive buffer with its step and undo position, and the step compare is
  // left out of the load enable because a reuse or a dropped tap never makes that buffer the newest
  // a core tap is kept off the buffer that holds the forward recovery point
  assign core_tap_write = core_tap_valid && !await_q && !point_pending && !fwd_tap;
  assign tap_write = core_tap_write || point_copy;
  assign buffer_tap_data = fwd_tap ? donor_tap_data : core_tap_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_serial_q <= {CW_CKPT_TAG_W{1'b0}};
      tap_step_q <= {CW_STEP_W{1'b0}};
      tap_undo_q <= {UNDO_POS_W{1'b0}};
      newest_q <= 1'b0;
      target_step_q <= {CW_STEP_W{1'b0}};
      target_serial_q <= {CW_CKPT_TAG_W{1'b0}};
      target_undo_q <= {UNDO_POS_W{1'b0}};
      target_replay_q <= {REPLAY_POS_W{1'b0}};
    end else begin
      if ((tap_taken && !tap_reuse) || point_validate) begin
        tap_serial_q <= tap_serial_q + 1'b1;
      end
      if (core_tap_write) begin
        tap_step_q <= tap_step;
        tap_undo_q <= undo_head;
      end
      if (validate) begin
        newest_q <= !newest_q;
        target_step_q <= tap_step_q;
        target_serial_q <= tap_serial_q;
        target_undo_q <= tap_undo_q;
        target_replay_q <= replay_vpos;
      end else if (point_validate) begin
        newest_q <= !newest_q;
        target_step_q <= point_step;
        target_serial_q <= tap_serial_q + 1'b1;
        target_undo_q <= point_undo;
        target_replay_q <= replay_vpos;
      end
    end
  end

  assign valid_pulse  = validate || point_validate;
  assign valid_step   = point_validate ? point_step : tap_step_q;
  assign valid_undo   = point_validate ? point_undo : tap_undo_q;
  assign valid_replay = replay_vpos;

  // forward recovery point, copied from the donor unless nothing has retired since the newest
  // checkpoint, and validated only after the restored cores have passed the signature check
  generate
    if (TRIPLE != 0) begin : g_point
      reg pending_q;
      reg [CW_STEP_W-1:0] step_q;
      reg [UNDO_POS_W-1:0] undo_q;
      wire [CW_STEP_W-1:0] donor_step;
      wire donor_taken;

      assign donor_step  = donor_tap_data[TAP_STEP_WORD*CW_XLEN+:CW_XLEN];
      assign donor_taken = fwd_tap && donor_tap_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
          step_q <= {CW_STEP_W{1'b0}};
          undo_q <= {UNDO_POS_W{1'b0}};
        end else begin
          if (donor_taken) begin
            pending_q <= (donor_step != target_step_q);
            step_q <= donor_step;
            undo_q <= fwd_undo;
          end else if (fwd_validate || fwd_drop) begin
            pending_q <= 1'b0;
          end
        end
      end

      // The donor's tap and its event are written whether or not P reuses the newest checkpoint,
      // and only the registered compare decides which buffer and view the restore reads, so the
      // step compare stays off the write path of the tap.
      assign point_copy = donor_taken;
      assign point_pending = pending_q;
      assign point_validate = fwd_validate && pending_q;
      assign point_step = step_q;
      assign point_undo = undo_q;
    end else begin : g_no_point
      assign point_copy = 1'b0;
      assign point_pending = 1'b0;
      assign point_validate = 1'b0;
      assign point_step = {CW_STEP_W{1'b0}};
      assign point_undo = {UNDO_POS_W{1'b0}};

      wire unused_point = &{1'b0, fwd_tap, fwd_validate, fwd_drop, donor_tap_valid, fwd_undo};
    end
  endgenerate

  assign fwd_step = point_step;
  assign fwd_target_undo = point_undo;

  assign target_step = target_step_q;
  assign target_serial = target_serial_q;
  assign target_undo = target_undo_q;
  assign target_replay = target_replay_q;

  // register shadow, which also takes the retirements compared after a third-core alarm and the
  // donor's own retirement
  assign shadow_write = ((vfy_valid || vfy_late) && vfy_rd_we && !vfy_trap) ||
      (point_copy && donor_ret_valid && donor_ret_rd_we);
  assign shadow_index = fwd_tap ? donor_ret_rd : vfy_rd;
  assign shadow_data = fwd_tap ? donor_ret_rd_data : vfy_rd_data;

  cw_ckpt_shadow #(
      .WORDS (WORDS),
      .DATA_W(DATA_W)
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (shadow_write),
      .wr_index   (shadow_index),
      .wr_data    (shadow_data),
      .view_switch(validate || point_validate),
      .view_revert(rb_restore_done && !point_validate),
      .rd_current (point_pending),
      .rd_index   (rst_index[CW_REG_IDX_W-1:0]),
      .rd_code    (shadow_code)
  );

  // csr buffers
  assign tap_buffer = !newest_q;

  cw_ckpt_csr #(
      .WORDS (WORDS),
      .DATA_W(DATA_W)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_boot_addr(cfg_boot_addr),
      .tap_write    (tap_write),
      .tap_buffer   (tap_buffer),
      .tap_data     (buffer_tap_data),
      .rd_buffer    (newest_q ^ point_pending),
      .rd_index     (rst_index),
      .rd_code      (csr_code)
  );

  // restore read port
  assign rst_in_range = (rst_index < WORDS);
  assign rst_is_gpr = rst_in_range && (rst_index >= CW_ARCH_GPR_FIRST) &&
      (rst_index <= CW_ARCH_GPR_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_code_q <= {CW_RESTORE_CODE_W{1'b0}};
    end else if (rst_is_gpr) begin
      rst_code_q <= shadow_code;
    end else if (rst_in_range) begin
      rst_code_q <= csr_code;
    end else begin
      rst_code_q <= {CW_RESTORE_CODE_W{1'b0}};
    end
  end

  assign rst_code = rst_code_q;

  // status counters
  assign stat_ckpt_valid = validate;
  assign stat_ckpt_hold = cfg_active && (core_hold || gate_ckpt_wait);

endmodule
