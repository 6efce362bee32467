module cw_recovery_chk (
    input wire clk,
    input wire rst_n,
    input wire cfg_split,
    input wire cmp_alarm,
    input wire vfy_valid,
    input wire stream_stop,
    input wire rb_halt,
    input wire rb_flush,
    input wire rb_ckpt_req,
    input wire rb_input_hold,
    input wire rb_irq_holdoff,
    input wire replay_full,
    input wire replay_last,
    input wire replay_end,
    input wire main_ret_valid,
    input wire gate_replay_armed,
    input wire gate_rsp_wait,
    input wire gate_ckpt_wait,
    input wire gate_ckpt_req,
    input wire gate_ckpt_done,
    input wire rb_restore_valid,
    input wire rb_stop,
    input wire undo_err_uncorr,
    input wire unwind_valid,
    input wire unwind_ready,
    input wire [12:0] unwind_addr,
    input wire [63:0] unwind_data,
    input wire undo_valid,
    input wire undo_ready,
    input wire stat_rollback,
    input wire stat_replay,
    input wire rb_replay_active,
    input wire late_valid,
    input wire late_input_read,
    input wire [1:0] late_trap_kind,
    input wire cfg_triple,
    input wire rb_tap_donor,
    input wire rb_freeze_third,
    input wire rb_freeze_check,
    input wire donor_tap_valid,
    input wire [1727:0] donor_tap_data,
    input wire donor_ret_valid,
    input wire [63:0] donor_ret_step,
    input wire vfy_late,
    input wire cmp_third_mask
);

  // the verified stream never carries an event of an alarm cycle or of a stopped stream
  a_stream_stops :
  assert property (@(posedge clk) disable iff (!rst_n) vfy_valid |-> !cmp_alarm && !stream_stop);

  // the delayed stream keeps the retire port's zero fields of a cycle without an event
  a_late_kind_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !late_valid && !cfg_split |-> !late_input_read && (late_trap_kind == 2'd0));

  // unwind writes and restore words only while the cores are halted
  a_unwind_halted :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_valid |-> rb_halt);
  a_restore_halted :
  assert property (@(posedge clk) disable iff (!rst_n) rb_restore_valid |-> rb_halt);

  // unwind write held until taken
  a_unwind_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwind_valid && !unwind_ready |=> unwind_valid && $stable(
      unwind_addr
  ) && $stable(
      unwind_data
  ));

  // After an escalation the only unwind write is the completion of the one presented in its
  // cycle. An uncorrectable entry stops the unwind in the cycle its report arrives.
  a_unwind_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_stop && !(unwind_valid && !unwind_ready) |=> !unwind_valid);
  a_undo_uncorr_stops :
  assert property (@(posedge clk) disable iff (!rst_n) undo_err_uncorr |-> rb_stop);
  a_replay_stops :
  assert property (@(posedge clk) disable iff (!rst_n) rb_stop |=> !rb_replay_active);
  a_restore_stops :
  assert property (@(posedge clk) disable iff (!rst_n) rb_stop |=> !rb_restore_valid);

  // core holds
  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_input_hold == (replay_full && (!rb_replay_active || (replay_last && main_ret_valid))));
  a_irq_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_irq_holdoff == (gate_replay_armed || rb_input_hold));

  // a full log holds the core already in the cycle of the last replayed retirement
  a_hold_at_replay_end :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end && $past(
      replay_full
  ) |-> $past(
      rb_input_hold
  ));
  a_replay_status :
  assert property (@(posedge clk) disable iff (!rst_n) stat_replay == rb_replay_active);

  // the gate waits for its checkpoint or for a response, never both
  a_gate_waits :
  assert property (@(posedge clk) disable iff (!rst_n) !(gate_ckpt_wait && gate_rsp_wait));

  // split mode: nothing but the gate answer
  a_split_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split |-> !(rb_halt || rb_flush || rb_ckpt_req || rb_restore_valid || unwind_valid ||
      stat_rollback || rb_replay_active));
  a_split_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split |-> gate_ckpt_done == gate_ckpt_req);
  a_split_undo :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_split && undo_valid |-> undo_ready);


  // the donor's tap (step count in word 2) shows the state after the retirement on its frozen
  // retire port
  a_donor_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_tap_donor && donor_tap_valid && donor_ret_valid |->
      donor_tap_data[128+:64] == donor_ret_step + 64'd1);

  // the shadow takes the compares made up to a third-core alarm only while the checker is frozen,
  // and in split mode the third core stays masked and nothing is frozen
  a_late_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) vfy_late |-> rb_freeze_check && !cmp_alarm);
  a_split_no_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split |-> cmp_third_mask && !rb_freeze_third && !rb_freeze_check && !rb_tap_donor);
  a_freeze_only_triple :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rb_freeze_third || rb_freeze_check) |-> cfg_triple);

endmodule

bind cw_recovery cw_recovery_chk u_recovery_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_split(cfg_split),
    .cmp_alarm(cmp_alarm),
    .vfy_valid(vfy_valid),
    .stream_stop(stream_stop),
    .rb_halt(rb_halt),
    .rb_flush(rb_flush),
    .rb_ckpt_req(rb_ckpt_req),
    .rb_input_hold(rb_input_hold),
    .rb_irq_holdoff(rb_irq_holdoff),
    .replay_full(replay_full),
    .replay_last(replay_last),
    .replay_end(replay_end),
    .main_ret_valid(main_ret_valid),
    .gate_replay_armed(gate_replay_armed),
    .gate_rsp_wait(gate_rsp_wait),
    .gate_ckpt_wait(gate_ckpt_wait),
    .gate_ckpt_req(gate_ckpt_req),
    .gate_ckpt_done(gate_ckpt_done),
    .rb_restore_valid(rb_restore_valid),
    .rb_stop(rb_stop),
    .undo_err_uncorr(undo_err_uncorr),
    .unwind_valid(unwind_valid),
    .unwind_ready(unwind_ready),
    .unwind_addr(unwind_addr),
    .unwind_data(unwind_data),
    .undo_valid(undo_valid),
    .undo_ready(undo_ready),
    .stat_rollback(stat_rollback),
    .stat_replay(stat_replay),
    .rb_replay_active(rb_replay_active),
    .late_valid(late_valid_q),
    .late_input_read(late_input_read_q),
    .late_trap_kind(late_trap_kind_q),
    .cfg_triple(cfg_triple),
    .rb_tap_donor(rb_tap_donor),
    .rb_freeze_third(rb_freeze_third),
    .rb_freeze_check(rb_freeze_check),
    .donor_tap_valid(donor_tap_valid),
    .donor_tap_data(donor_tap_data),
    .donor_ret_valid(donor_ret_valid),
    .donor_ret_step(donor_ret_step),
    .vfy_late(vfy_late),
    .cmp_third_mask(cmp_third_mask)
);
