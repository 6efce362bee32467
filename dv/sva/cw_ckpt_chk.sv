module cw_ckpt_chk (
    clk,
    rst_n,
    cfg_active,
    alarm,
    rb_start,
    rb_restore_done,
    gate_ckpt_req,
    gate_ckpt_done,
    core_ckpt_req,
    core_tap_valid,
    valid_pulse,
    target_step,
    target_serial,
    target_undo,
    target_replay,
    rb_active_q,
    req_sent_q,
    await_q,
    tap_taken,
    tap_reuse,
    tap_new,
    tap_write,
    tap_buffer,
    newest_q,
    tap_serial_q,
    fwd_tap,
    fwd_validate,
    donor_tap_valid,
    fwd_undo,
    point_copy,
    point_pending,
    point_validate,
    point_step,
    core_tap_write
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TARGET_W = CW_STEP_W + CW_CKPT_TAG_W + CW_UNDO_POS_W + CW_REPLAY_POS_W;
  localparam VALIDATE_DELAY = 4;

  input wire clk;
  // disable iff reads the reset as a level
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire cfg_active;
  input wire alarm;
  input wire rb_start;
  input wire rb_restore_done;
  input wire gate_ckpt_req;
  input wire gate_ckpt_done;
  input wire core_ckpt_req;
  input wire core_tap_valid;
  input wire valid_pulse;
  input wire [CW_STEP_W-1:0] target_step;
  input wire [CW_CKPT_TAG_W-1:0] target_serial;
  input wire [CW_UNDO_POS_W-1:0] target_undo;
  input wire [CW_REPLAY_POS_W-1:0] target_replay;
  input wire rb_active_q;
  input wire req_sent_q;
  input wire await_q;
  input wire tap_taken;
  input wire tap_reuse;
  input wire tap_new;
  input wire tap_write;
  input wire tap_buffer;
  input wire newest_q;
  input wire [CW_CKPT_TAG_W-1:0] tap_serial_q;
  input wire fwd_tap;
  input wire fwd_validate;
  input wire donor_tap_valid;
  input wire [CW_UNDO_POS_W-1:0] fwd_undo;
  input wire point_copy;
  input wire point_pending;
  input wire point_validate;
  input wire [CW_STEP_W-1:0] point_step;
  input wire core_tap_write;

  wire [TARGET_W-1:0] target = {target_step, target_serial, target_undo, target_replay};

  // own view of an open gate request, a rollback in progress, recent taps and the serial
  reg chk_gate_open_q;
  reg chk_rollback_q;
  reg [VALIDATE_DELAY-1:0] chk_tap_new_q;
  reg chk_serial_step_q;
  reg [CW_CKPT_TAG_W-1:0] chk_serial_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_gate_open_q <= 1'b0;
      chk_rollback_q <= 1'b0;
      chk_tap_new_q <= {VALIDATE_DELAY{1'b0}};
      chk_serial_step_q <= 1'b0;
      chk_serial_q <= {CW_CKPT_TAG_W{1'b0}};
    end else begin
      chk_tap_new_q <= {chk_tap_new_q[VALIDATE_DELAY-2:0], tap_new};
      chk_serial_step_q <= (tap_taken && !tap_reuse) || point_validate;
      chk_serial_q <= tap_serial_q;

      if (rb_start || gate_ckpt_done) begin
        chk_gate_open_q <= 1'b0;
      end else if (gate_ckpt_req) begin
        chk_gate_open_q <= 1'b1;
      end

      if (rb_start) begin
        chk_rollback_q <= 1'b1;
      end else if (rb_restore_done) begin
        chk_rollback_q <= 1'b0;
      end
    end
  end

  // request pulses
  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) core_ckpt_req |=> !core_ckpt_req);

  a_req_split :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_active |-> !core_ckpt_req);

  a_req_not_awaiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_ckpt_req |-> !req_sent_q && (!await_q || valid_pulse) && !rb_start);

  a_req_not_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) core_ckpt_req |-> !rb_active_q);

  a_sent_or_await :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_sent_q && await_q));

  // taps
  a_tap_not_awaiting :
  assert property (@(posedge clk) disable iff (!rst_n) core_tap_valid |-> !await_q);

  a_tap_not_target :
  assert property (@(posedge clk) disable iff (!rst_n) tap_write |-> (tap_buffer != newest_q));

  a_serial_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_serial_q == chk_serial_q + {{(CW_CKPT_TAG_W - 1) {1'b0}}, chk_serial_step_q});

  // validation
  a_valid_after_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pulse && !point_validate |-> chk_tap_new_q[VALIDATE_DELAY-1]);

  a_valid_no_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) valid_pulse |-> !alarm && !rb_start);

  a_valid_not_rollback :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rollback_q |-> !valid_pulse || point_validate);

  a_target_moves_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_pulse |=> $stable(target));

  // rollback target
  a_target_stable :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rollback_q |-> $stable(target));

  // gate answers
  a_gate_done_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_active && gate_ckpt_done |-> chk_gate_open_q || gate_ckpt_req);

  a_gate_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_active && gate_ckpt_done |=> !gate_ckpt_done);

  a_gate_done_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_active |-> gate_ckpt_done == gate_ckpt_req);


  // forward recovery point: the donor answers the tap in the same cycle, a reused checkpoint has the
  // undo position of the recovery point, the buffer that holds the point is never overwritten, and
  // a validated point lies after the checkpoint it replaces
  a_donor_answers :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_tap |-> donor_tap_valid);
  a_point_reuse_undo :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_tap && donor_tap_valid && !point_copy |-> fwd_undo == target_undo);
  a_point_kept :
  assert property (@(posedge clk) disable iff (!rst_n) point_pending |-> !core_tap_write);
  a_point_copy_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      point_copy |-> tap_write && (tap_buffer == !newest_q) && !point_pending);
  a_point_after_target :
  assert property (@(posedge clk) disable iff (!rst_n) point_validate |-> point_step > target_step);
  a_point_validate_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      point_validate |-> fwd_validate && !await_q && rb_restore_done);

endmodule

bind cw_ckpt cw_ckpt_chk u_ckpt_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_active     (cfg_active),
    .alarm          (alarm),
    .rb_start       (rb_start),
    .rb_restore_done(rb_restore_done),
    .gate_ckpt_req  (gate_ckpt_req),
    .gate_ckpt_done (gate_ckpt_done),
    .core_ckpt_req  (core_ckpt_req),
    .core_tap_valid (core_tap_valid),
    .valid_pulse    (valid_pulse),
    .target_step    (target_step),
    .target_serial  (target_serial),
    .target_undo    (target_undo),
    .target_replay  (target_replay),
    .rb_active_q    (rb_active_q),
    .req_sent_q     (req_sent_q),
    .await_q        (await_q),
    .tap_taken      (tap_taken),
    .tap_reuse      (tap_reuse),
    .tap_new        (tap_new),
    .tap_write      (tap_write),
    .tap_buffer     (tap_buffer),
    .newest_q       (newest_q),
    .tap_serial_q   (tap_serial_q),
    .fwd_tap        (fwd_tap),
    .fwd_validate   (fwd_validate),
    .donor_tap_valid(donor_tap_valid),
    .fwd_undo       (fwd_undo),
    .point_copy     (point_copy),
    .point_pending  (point_pending),
    .point_validate (point_validate),
    .point_step     (point_step),
    .core_tap_write (core_tap_write)
);
