module cw_rb_ctl_chk #(
    parameter COUNT_W = 10,
    parameter LIMIT   = 400
) (
    input wire clk,
    input wire rst_n,
    input wire cfg_active,
    input wire alarm,
    input wire cmp_mask,
    input wire main_stat_idle,
    input wire main_stat_wfi,
    input wire replay_active,
    input wire gate_rsp_wait,
    input wire core_parked,
    input wire rb_start,
    input wire rb_halt,
    input wire rb_flush,
    input wire rb_stop,
    input wire unwind_start,
    input wire unwind_done,
    input wire restore_valid,
    input wire [5:0] restore_index,
    input wire restore_done,
    input wire replay_start,
    input wire gate_replay_arm,
    input wire horizon_req,
    input wire stat_rollback,
    input wire stat_recovery_valid,
    input wire [31:0] stat_recovery_cycles,
    input wire flt_recovered,
    input wire flt_escalated,
    input wire flt_rb_window,
    input wire flt_rb_limit,
    input wire flt_rb_mismatch,
    input wire flt_log_uncorr,
    input wire [COUNT_W-1:0] count_q,
    input wire cfg_triple,
    input wire third_alarm,
    input wire cmp_third_mask,
    input wire stream_extend,
    input wire rb_freeze_third,
    input wire rb_freeze_check,
    input wire rb_donor_sel,
    input wire rb_tap_donor,
    input wire fwd_validate,
    input wire fwd_drop,
    input wire stat_forward,
    input wire [2:0] stat_forward_fallback,
    input wire stat_forward_event,
    input wire stat_fallback_event,
    input wire flt_forward,
    input wire flt_alarm_third
);

  `include "cw_params.vh"
  `include "cw_recovery.vh"

  // bit n is set once the sample n cycles back lies in the last reset or after it. a $past
  // deeper than one cycle is qualified by its bit, so that a sample from before a one-cycle
  // reset reads as zero, as after a longer reset.
  localparam HISTORY = 3;
  reg [HISTORY:1] history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= {{(HISTORY - 1) {1'b0}}, 1'b1};
    end else begin
      history_q <= {history_q[HISTORY-1:1], 1'b1};
    end
  end

  // start and split mode
  a_start_on_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_start |-> (alarm || (cfg_triple && third_alarm)) && rb_halt && (cmp_mask || !alarm));
  a_split_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_active |-> !(rb_start || rb_halt || cmp_mask || rb_flush || restore_valid));

  // every step of the sequence happens with the cores halted and the comparators masked
  a_flush_halted :
  assert property (@(posedge clk) disable iff (!rst_n) rb_flush |-> rb_halt && cmp_mask);
  a_unwind_halted :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_start |-> rb_halt && cmp_mask);
  a_restore_halted :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid |-> rb_halt && cmp_mask);
  a_setup_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (replay_start || gate_replay_arm || restore_done) |-> rb_halt && cmp_mask);

  // restore words in index order, one a cycle
  a_restore_order :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid && $past(
      restore_valid
  ) |-> restore_index == $past(
      restore_index
  ) + 6'd1);
  a_restore_first :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid && !$past(
      restore_valid
  ) |-> restore_index == 6'd0);

  // the flush comes before the unwind and the restore
  a_unwind_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rb_flush |-> !restore_valid && !unwind_start);

  // halted cycles from the start to the flush or a stop, k in cycle T+k
  reg unflushed_q;
  reg [3:0] halted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unflushed_q <= 1'b0;
      halted_q <= 4'd0;
    end else if (rb_start) begin
      unflushed_q <= 1'b1;
      halted_q <= 4'd1;
    end else if (unflushed_q) begin
      unflushed_q <= !rb_flush && !rb_stop;
      if (halted_q != 4'hf) begin
        halted_q <= halted_q + 4'd1;
      end
    end
  end

  // flush between T+2 and T+8
  a_flush_early :
  assert property (@(posedge clk) disable iff (!rst_n) rb_start |=> !rb_flush);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      unflushed_q && !rb_flush && !rb_stop && main_stat_idle |=> rb_flush);
  a_flush_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      unflushed_q && !rb_flush && !rb_stop && core_parked && (halted_q >= 4'd4) |=> rb_flush);
  a_flush_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      unflushed_q && (halted_q >= 4'd8) |-> rb_flush);

  // reports
  a_escalation_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_escalated == (flt_rb_window || flt_rb_limit || flt_rb_mismatch || flt_log_uncorr));
  a_recovered_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_recovered |-> stat_recovery_valid && !flt_escalated);
  a_recovery_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_recovery_valid |-> (stat_recovery_cycles != 32'd0) &&
      (stat_recovery_cycles <= LIMIT));
  a_rollback_status :
  assert property (@(posedge clk) disable iff (!rst_n) stat_rollback |-> rb_halt || !cmp_mask);

  // the count runs through the halt and stops while the resumed core waits for an outside event
  a_halt_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stat_rollback || stat_forward) && rb_halt |=> count_q == $past(
      count_q
  ) + 1'b1);
  a_wait_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stat_rollback || stat_forward) && !rb_halt &&
      (gate_rsp_wait || (main_stat_wfi && !replay_active)) |=>
      $stable(
      count_q
  ));
  a_resume_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stat_rollback || stat_forward) && !rb_halt && !gate_rsp_wait &&
      !(main_stat_wfi && !replay_active) |=>
      count_q == $past(
      count_q
  ) + 1'b1);
  a_unwind_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_done |-> !$past(unwind_done));

  // an escalation stops the sequence in its own cycle, and the stop lasts until reset
  a_stop_on_escalation :
  assert property (@(posedge clk) disable iff (!rst_n) flt_escalated |-> $past(rb_stop));
  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) rb_stop |=> rb_stop);
  a_stop_halted :
  assert property (@(posedge clk) disable iff (!rst_n) rb_stop |=> rb_halt && cmp_mask);
  a_stop_no_arm :
  assert property (@(posedge clk) disable iff (!rst_n) rb_stop |-> !gate_replay_arm);
  a_stop_no_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_stop |=> !(unwind_start || restore_valid || restore_done || replay_start || horizon_req ||
      flt_recovered || flt_forward || rb_tap_donor || fwd_validate || stat_fallback_event));

  // triple-core mode only, and the third-core compares stay masked outside it
  a_third_masked_outside :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_triple |-> cmp_third_mask);
  a_forward_triple :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rb_freeze_third || rb_freeze_check || rb_tap_donor || stream_extend || stat_forward ||
       flt_forward) |-> cfg_triple);

  // one donor, frozen from the start for four cycles with the cores halted and named from the
  // second, tapped in its last frozen cycle
  a_freeze_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(rb_freeze_third && rb_freeze_check));
  a_freeze_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rb_freeze_third || rb_freeze_check) |-> rb_halt);
  a_freeze_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rb_freeze_third || rb_freeze_check) && !rb_start |-> rb_donor_sel == rb_freeze_check);
  a_freeze_third_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rb_freeze_third
  ) |-> rb_start ##1 rb_freeze_third ##1 rb_freeze_third ##1 rb_freeze_third ##1 !rb_freeze_third);
  a_freeze_check_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rb_freeze_check
  ) |-> rb_start ##1 rb_freeze_check ##1 rb_freeze_check ##1 rb_freeze_check ##1 !rb_freeze_check);
  a_tap_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_tap_donor |-> (rb_freeze_third || rb_freeze_check) && history_q[3] && $past(
      rb_start, 3
  ));
  a_extend_checker_donor :
  assert property (@(posedge clk) disable iff (!rst_n) stream_extend |-> rb_freeze_check);

  // forward and rollback status exclude each other, and the reports name their kind
  a_forward_status :
  assert property (@(posedge clk) disable iff (!rst_n) !(stat_forward && stat_rollback));
  a_forward_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_forward |-> stat_forward_event && stat_recovery_valid && !flt_recovered &&
      !flt_escalated);
  a_forward_event :
  assert property (@(posedge clk) disable iff (!rst_n) stat_forward_event |-> flt_forward);
  a_fallback_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_fallback_event |-> (stat_forward_fallback != 3'd0) && (stat_forward_fallback <= 3'd5));
  a_validate_at_restore_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_validate |-> restore_done && rb_halt && cmp_mask);
  a_drop_not_validated :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_drop |=> !fwd_validate);
  a_alarm_third_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_alarm_third |-> cfg_triple && third_alarm);

endmodule

bind cw_rb_ctl cw_rb_ctl_chk #(
    .COUNT_W(COUNT_W),
    .LIMIT  (LIMIT)
) u_rb_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_active(cfg_active),
    .alarm(alarm),
    .cmp_mask(cmp_mask),
    .main_stat_idle(main_stat_idle),
    .main_stat_wfi(main_stat_wfi),
    .replay_active(replay_active),
    .gate_rsp_wait(gate_rsp_wait),
    .core_parked(core_parked),
    .rb_start(rb_start),
    .rb_halt(rb_halt),
    .rb_flush(rb_flush),
    .rb_stop(rb_stop),
    .unwind_start(unwind_start),
    .unwind_done(unwind_done),
    .restore_valid(restore_valid),
    .restore_index(restore_index),
    .restore_done(restore_done),
    .replay_start(replay_start),
    .gate_replay_arm(gate_replay_arm),
    .horizon_req(horizon_req),
    .stat_rollback(stat_rollback),
    .stat_recovery_valid(stat_recovery_valid),
    .stat_recovery_cycles(stat_recovery_cycles),
    .flt_recovered(flt_recovered),
    .flt_escalated(flt_escalated),
    .flt_rb_window(flt_rb_window),
    .flt_rb_limit(flt_rb_limit),
    .flt_rb_mismatch(flt_rb_mismatch),
    .flt_log_uncorr(flt_log_uncorr),
    .count_q(count_q),
    .cfg_triple(cfg_triple),
    .third_alarm(third_alarm),
    .cmp_third_mask(cmp_third_mask),
    .stream_extend(stream_extend),
    .rb_freeze_third(rb_freeze_third),
    .rb_freeze_check(rb_freeze_check),
    .rb_donor_sel(rb_donor_sel),
    .rb_tap_donor(rb_tap_donor),
    .fwd_validate(fwd_validate),
    .fwd_drop(fwd_drop),
    .stat_forward(stat_forward),
    .stat_forward_fallback(stat_forward_fallback),
    .stat_forward_event(stat_forward_event),
    .stat_fallback_event(stat_fallback_event),
    .flt_forward(flt_forward),
    .flt_alarm_third(flt_alarm_third)
);
