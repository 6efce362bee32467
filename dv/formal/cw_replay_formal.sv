module cw_replay_formal (
    clk,
    rst_n,
    ret_valid,
    ret_input_read,
    ret_trap_kind,
    ret_trap_cause,
    other_cause,
    boundary
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter DEPTH = 8;
  parameter POS_W = 4;

  localparam HIGH = DEPTH - 2;
  localparam VFY_DELAY = CW_ALARM_LATENCY;
  localparam FREEZE_W = 4;
  localparam [FREEZE_W-1:0] FREEZE_LAST = CW_CKPT_FREEZE_MAX - 1;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_VALIDATE = 2'd3;

  // core boundary states
  localparam CORE_W = 2;
  localparam [CORE_W-1:0] CORE_RUN = 2'd0;
  localparam [CORE_W-1:0] CORE_FREEZE = 2'd1;
  localparam [CORE_W-1:0] CORE_TAP = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire ret_valid;
  input wire ret_input_read;
  input wire [CW_TRAP_KIND_W-1:0] ret_trap_kind;
  input wire [CW_CAUSE_W-1:0] ret_trap_cause;
  input wire other_cause;
  input wire boundary;

  wire high;
  wire full;
  wire [POS_W-1:0] vpos;
  wire replay_active;
  wire event_valid;
  wire [CW_STEP_W-1:0] event_step;
  wire [CW_REPLAY_KIND_W-1:0] event_kind;
  wire [CW_CAUSE_W-1:0] event_cause;
  wire read_valid;
  wire [CW_XLEN-1:0] read_value;
  wire replay_end;
  wire mismatch;
  wire err_corr;
  wire err_uncorr;

  // formal start
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // verified stream, four cycles behind with no alarm. step counts only matter in replay, which
  // is left off here, so every event carries step zero.
  reg [VFY_DELAY-1:0] vfy_valid_q;
  reg [VFY_DELAY-1:0] vfy_read_q;
  reg [VFY_DELAY*CW_TRAP_KIND_W-1:0] vfy_kind_q;
  reg [VFY_DELAY*CW_CAUSE_W-1:0] vfy_cause_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfy_valid_q <= {VFY_DELAY{1'b0}};
      vfy_read_q  <= {VFY_DELAY{1'b0}};
      vfy_kind_q  <= {(VFY_DELAY * CW_TRAP_KIND_W) {1'b0}};
      vfy_cause_q <= {(VFY_DELAY * CW_CAUSE_W) {1'b0}};
    end else begin
      vfy_valid_q <= {vfy_valid_q[VFY_DELAY-2:0], ret_valid};
      vfy_read_q  <= {vfy_read_q[VFY_DELAY-2:0], ret_input_read};
      vfy_kind_q  <= {vfy_kind_q[(VFY_DELAY-1)*CW_TRAP_KIND_W-1:0], ret_trap_kind};
      vfy_cause_q <= {vfy_cause_q[(VFY_DELAY-1)*CW_CAUSE_W-1:0], ret_trap_cause};
    end
  end

  // checkpoint engine and core boundary
  reg high_q;
  reg held_q;
  reg sent_q;
  reg await_q;
  reg [AGE_W-1:0] age_q;
  reg [CORE_W-1:0] core_q;
  reg [FREEZE_W-1:0] freeze_q;

  wire validate = await_q && (age_q == AGE_VALIDATE);
  wire cause = (high && !high_q) || other_cause;
  wire want = held_q || cause;
  wire ckpt_req = want && !sent_q && (!await_q || validate);
  wire tap = (core_q == CORE_TAP);
  wire hold = (core_q != CORE_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= 1'b0;
      held_q <= 1'b0;
      sent_q <= 1'b0;
      await_q <= 1'b0;
      age_q <= {AGE_W{1'b0}};
      core_q <= CORE_RUN;
      freeze_q <= {FREEZE_W{1'b0}};
    end else begin
      high_q <= high;
      held_q <= want && !ckpt_req && !sent_q;
      if (tap) begin
        sent_q <= 1'b0;
      end else if (ckpt_req) begin
        sent_q <= 1'b1;
      end
      if (tap) begin
        await_q <= 1'b1;
        age_q   <= {AGE_W{1'b0}};
      end else if (await_q) begin
        await_q <= (age_q != AGE_VALIDATE);
        age_q   <= age_q + 1'b1;
      end
      case (core_q)
        CORE_RUN: begin
          if (ckpt_req) begin
            core_q   <= boundary ? CORE_TAP : CORE_FREEZE;
            freeze_q <= {FREEZE_W{1'b0}};
          end
        end
        CORE_FREEZE: begin
          freeze_q <= freeze_q + 1'b1;
          if (boundary) begin
            core_q <= CORE_TAP;
          end
        end
        default: begin
          core_q   <= ckpt_req ? CORE_FREEZE : CORE_RUN;
          freeze_q <= {FREEZE_W{1'b0}};
        end
      endcase
    end
  end

  cw_replay_log #(
      .DEPTH(DEPTH),
      .HIGH (HIGH),
      .POS_W(POS_W)
  ) u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_active    (1'b1),
      .ret_valid     (ret_valid),
      .ret_step      ({CW_STEP_W{1'b0}}),
      .ret_input_read(ret_input_read),
      .ret_trap_kind (ret_trap_kind),
      .ret_trap_cause(ret_trap_cause),
      .rb_start      (1'b0),
      .vfy_valid     (vfy_valid_q[VFY_DELAY-1]),
      .vfy_step      ({CW_STEP_W{1'b0}}),
      .vfy_insn      ({CW_INSN_W{1'b0}}),
      .vfy_input_read(vfy_read_q[VFY_DELAY-1]),
      .vfy_trap_kind (vfy_kind_q[(VFY_DELAY-1)*CW_TRAP_KIND_W+:CW_TRAP_KIND_W]),
      .vfy_trap_cause(vfy_cause_q[(VFY_DELAY-1)*CW_CAUSE_W+:CW_CAUSE_W]),
      .vfy_rd_data   ({CW_XLEN{1'b0}}),
      .high          (high),
      .full          (full),
      .vpos          (vpos),
      .free_valid    (validate),
      .free_pos      (vpos),
      .replay_start  (1'b0),
      .replay_stop   (1'b0),
      .replay_from   ({POS_W{1'b0}}),
      .replay_step   ({CW_STEP_W{1'b0}}),
      .replay_horizon({CW_STEP_W{1'b0}}),
      .replay_active (replay_active),
      .event_valid   (event_valid),
      .event_step    (event_step),
      .event_kind    (event_kind),
      .event_cause   (event_cause),
      .read_valid    (read_valid),
      .read_value    (read_value),
      .replay_end    (replay_end),
      .mismatch      (mismatch),
      .err_corr      (err_corr),
      .err_uncorr    (err_uncorr)
  );

  // event classes as the log counts them
  wire ret_read = ret_valid && ret_input_read && (ret_trap_kind == CW_TRAP_NONE);
  wire ret_trap = ret_valid && ((ret_trap_kind == CW_TRAP_INTERRUPT) ||
      ((ret_trap_kind == CW_TRAP_DEBUG) && (ret_trap_cause == CW_DEBUG_CAUSE_HALTREQ)));
  wire ret_event = ret_read || ret_trap;

  // core timing: an input read samples in writeback and shows on the port one cycle later, a
  // trap is taken in the memory stage and shows two cycles later
  reg [1:0] read_history_q;
  reg [1:0] full_history_q;
  reg [1:0] block_history_q;
  reg [2:0] trap_history_q;
  reg trap_seen_q;
  reg high_freeze_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_history_q <= 2'b00;
      full_history_q <= 2'b00;
      block_history_q <= 2'b00;
      trap_history_q <= 3'b000;
      trap_seen_q <= 1'b0;
      high_freeze_q <= 1'b0;
    end else begin
      read_history_q <= {read_history_q[0], ret_read};
      full_history_q <= {full_history_q[0], full};
      block_history_q <= {block_history_q[0], ckpt_req || hold};
      trap_history_q <= {trap_history_q[1:0], ret_trap};
      trap_seen_q <= trap_seen_q || ret_trap;
      // the freeze was requested by the high-water mark alone
      if (ckpt_req) begin
        high_freeze_q <= high && !high_q && !other_cause && !held_q;
      end
    end
  end

  // environment
  always @* begin
    if (init_q) begin
      u_start_in_reset : assume (!rst_n);
    end
    if (rst_n) begin
      u_read_spacing : assume (!ret_read || (read_history_q == 2'b00));
      u_read_held : assume (!ret_read || !full_history_q[0]);
      u_trap_held : assume (!ret_trap || (!full_history_q[1] && !block_history_q[1]));
      u_trap_refill : assume (!ret_event || (trap_history_q == 3'b000));
      u_tap_quiet : assume (!ret_valid || !tap);
      u_boundary_bound : assume (!(core_q == CORE_FREEZE) || (freeze_q != FREEZE_LAST) || boundary);
    end
  end

  // an event that finds the log full is dropped, which the hold level must prevent
  wire lost = u_log.lost;

  // properties
  always @* begin
    if (rst_n) begin
      a_no_loss : assert (!lost);
    end
  end

  // scenarios
  always @* begin
    if (rst_n) begin
      c_high : cover (high && !high_q);
      c_hold : cover (full && !full_history_q[0]);
      c_hold_reads : cover (full && !full_history_q[0] && !trap_seen_q);
      c_hold_in_freeze :
      cover (full && !full_history_q[0] && !trap_seen_q && hold && high_freeze_q);
      c_hold_traps : cover (full && !full_history_q[0] && (read_history_q == 2'b00) && trap_seen_q);
    end
  end

endmodule
