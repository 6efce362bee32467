module cw_fault_cover (
    clk,
    por_n,
    src_fault,
    fault_irq,
    safe_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_fault.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire por_n;
  input wire [CW_FAULT_SRC_W-1:0] src_fault;
  input wire fault_irq;
  input wire safe_state;

  // verilog_format: off
  // fault sources
  c_src_tcm_corr : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_TCM_CORR]);
  c_src_log_corr : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_LOG_CORR]);
  c_src_alarm : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_ALARM]);
  c_src_recovered : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_RECOVERED]);
  c_src_escalated : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_ESCALATED]);
  c_src_cmp_pair : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_CMP_PAIR]);
  c_src_selftest : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_SELFTEST]);
  c_src_tcm_uncorr : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_TCM_UNCORR]);
  c_src_log_uncorr : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_LOG_UNCORR]);
  c_src_watchdog : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_WATCHDOG]);
  c_src_reaction : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_REACTION]);
  c_src_bus_timeout : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_BUS_TIMEOUT]);
  c_src_bus_error : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_BUS_ERROR]);
  c_src_rb_interrupted : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_RB_INTERRUPTED]);
  c_src_alarm_fatal : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_ALARM_FATAL]);
  c_src_safe_req : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_SAFE_REQ]);
  c_src_rb_window : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_RB_WINDOW]);
  c_src_rb_limit : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_RB_LIMIT]);
  c_src_rb_mismatch : cover property (@(posedge clk) disable iff (!por_n) src_fault[CW_FAULT_RB_MISMATCH]);

  // outputs
  c_fault_irq : cover property (@(posedge clk) disable iff (!por_n) $rose(fault_irq));
  c_safe_state : cover property (@(posedge clk) disable iff (!por_n) $rose(safe_state));
  // verilog_format: on

endmodule

module cw_cmp_cover (
    clk,
    rst_n,
    cmp_alarm,
    cmp_selftest_busy
);

  input wire clk;
  input wire rst_n;
  input wire cmp_alarm;
  input wire cmp_selftest_busy;

  // verilog_format: off
  c_alarm_in_selftest : cover property (@(posedge clk) disable iff (!rst_n) $rose(cmp_alarm) && cmp_selftest_busy);
  // verilog_format: on

endmodule

module cw_selftest_cover (
    clk,
    rst_n,
    st_inject_a,
    st_inject_b,
    st_round_done
);

  parameter LANES = 7;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] st_inject_a;
  input wire [LANES-1:0] st_inject_b;
  input wire st_round_done;

  // verilog_format: off
  c_selftest_step_a : cover property (@(posedge clk) disable iff (!rst_n) |st_inject_a);
  c_selftest_step_b : cover property (@(posedge clk) disable iff (!rst_n) |st_inject_b);
  c_selftest_round : cover property (@(posedge clk) disable iff (!rst_n) st_round_done);
  // verilog_format: on

endmodule

module cw_ckpt_cover (
    clk,
    rst_n,
    cfg_active,
    alarm,
    gate_live,
    undo_high,
    undo_high_q,
    replay_high,
    replay_high_q,
    horizon_req,
    interval_due,
    cause,
    await_q,
    validate,
    tap_new,
    tap_reuse,
    core_tap_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RESV_BIT = (CW_ARCH_MODE - CW_ARCH_GPR_LAST) * CW_XLEN + CW_MODE_RESV_VALID_BIT;

  input wire clk;
  input wire rst_n;
  input wire cfg_active;
  input wire alarm;
  input wire gate_live;
  input wire undo_high;
  input wire undo_high_q;
  input wire replay_high;
  input wire replay_high_q;
  input wire horizon_req;
  input wire interval_due;
  input wire cause;
  input wire await_q;
  input wire validate;
  input wire tap_new;
  input wire tap_reuse;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_TAP_W-1:0] core_tap_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // verilog_format: off
  // checkpoint causes
  c_cause_interval : cover property (@(posedge clk) disable iff (!rst_n) cfg_active && interval_due);
  c_cause_device : cover property (@(posedge clk) disable iff (!rst_n) gate_live);
  c_cause_undo_high : cover property (@(posedge clk) disable iff (!rst_n) cfg_active && undo_high && !undo_high_q);
  c_cause_replay_high : cover property (@(posedge clk) disable iff (!rst_n) cfg_active && replay_high && !replay_high_q);
  c_cause_horizon : cover property (@(posedge clk) disable iff (!rst_n) cfg_active && horizon_req);

  // boundary and validation
  c_ckpt_validated : cover property (@(posedge clk) disable iff (!rst_n) validate);
  c_ckpt_reuse : cover property (@(posedge clk) disable iff (!rst_n) tap_reuse);
  c_ckpt_request_held : cover property (@(posedge clk) disable iff (!rst_n) cause && await_q && !validate);
  c_ckpt_copy_alarm : cover property (@(posedge clk) disable iff (!rst_n) await_q && alarm);
  c_ckpt_reservation : cover property (@(posedge clk) disable iff (!rst_n) tap_new && core_tap_data[RESV_BIT]);
  // verilog_format: on

endmodule

module cw_undo_cover (
    clk,
    rst_n,
    cfg_active,
    app_valid,
    app_ready,
    high,
    head,
    unwind_start,
    unwind_to,
    err_uncorr
);

  parameter POS_W = 9;
  parameter HIGH = 254;

  localparam [POS_W-1:0] POS_HIGH = HIGH;

  input wire clk;
  input wire rst_n;
  input wire cfg_active;
  input wire app_valid;
  input wire app_ready;
  input wire high;
  input wire [POS_W-1:0] head;
  input wire unwind_start;
  input wire [POS_W-1:0] unwind_to;
  input wire err_uncorr;

  // verilog_format: off
  c_undo_high : cover property (@(posedge clk) disable iff (!rst_n) $rose(high));
  c_undo_store_waits : cover property (@(posedge clk) disable iff (!rst_n) cfg_active && app_valid && !app_ready);
  c_unwind : cover property (@(posedge clk) disable iff (!rst_n) unwind_start);
  c_unwind_full : cover property (@(posedge clk) disable iff (!rst_n) unwind_start && ((head - unwind_to) >= POS_HIGH));
  c_unwind_uncorr : cover property (@(posedge clk) disable iff (!rst_n) err_uncorr);
  // verilog_format: on

endmodule

module cw_replay_cover (
    clk,
    rst_n,
    record,
    vfy_read,
    vfy_irq,
    vfy_debug,
    take_read,
    take_event,
    event_kind_q,
    start,
    start_at_horizon,
    stray,
    at_horizon,
    remain_after,
    high,
    full,
    replay_end,
    err_uncorr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter POS_W = 7;

  input wire clk;
  input wire rst_n;
  input wire record;
  input wire vfy_read;
  input wire vfy_irq;
  input wire vfy_debug;
  input wire take_read;
  input wire take_event;
  input wire [CW_REPLAY_KIND_W-1:0] event_kind_q;
  input wire start;
  input wire start_at_horizon;
  input wire stray;
  input wire at_horizon;
  input wire [POS_W-1:0] remain_after;
  input wire high;
  input wire full;
  input wire replay_end;
  input wire err_uncorr;

  // verilog_format: off
  // entries recorded and replayed, by kind
  c_record_irq : cover property (@(posedge clk) disable iff (!rst_n) record && vfy_irq);
  c_record_debug : cover property (@(posedge clk) disable iff (!rst_n) record && vfy_debug);
  c_record_read : cover property (@(posedge clk) disable iff (!rst_n) record && vfy_read);
  c_replay_irq : cover property (@(posedge clk) disable iff (!rst_n) take_event && (event_kind_q == CW_REPLAY_IRQ));
  c_replay_debug : cover property (@(posedge clk) disable iff (!rst_n) take_event && (event_kind_q == CW_REPLAY_DEBUG));
  c_replay_read : cover property (@(posedge clk) disable iff (!rst_n) take_read);

  // log limits and the horizon
  c_replay_high : cover property (@(posedge clk) disable iff (!rst_n) $rose(high));
  c_replay_full : cover property (@(posedge clk) disable iff (!rst_n) $rose(full));
  c_replay_end : cover property (@(posedge clk) disable iff (!rst_n) replay_end);
  c_replay_start_at_horizon : cover property (@(posedge clk) disable iff (!rst_n) start && start_at_horizon);

  // escalation rules 4, 7 and 8, and 9
  c_replay_uncorr : cover property (@(posedge clk) disable iff (!rst_n) err_uncorr);
  c_replay_stray : cover property (@(posedge clk) disable iff (!rst_n) stray);
  c_replay_short : cover property (@(posedge clk) disable iff (!rst_n) at_horizon && (remain_after != {POS_W{1'b0}}));
  // verilog_format: on

endmodule

module cw_rb_cover (
    clk,
    rst_n,
    rb_start,
    restore_uncorr_main,
    restore_uncorr_check,
    gate_replay_arm,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rec_uncorr,
    rec_corr_new,
    rec_armed_q,
    rec_answer_q,
    stat_rollback,
    flt_recovered,
    flt_rb_window,
    flt_rb_limit,
    flt_rb_interrupted
);

  input wire clk;
  input wire rst_n;
  input wire rb_start;
  input wire restore_uncorr_main;
  input wire restore_uncorr_check;
  input wire gate_replay_arm;
  input wire gate_replay_armed;
  input wire gate_replay_mismatch;
  input wire gate_rec_uncorr;
  input wire rec_corr_new;
  input wire rec_armed_q;
  input wire rec_answer_q;
  input wire stat_rollback;
  input wire flt_recovered;
  input wire flt_rb_window;
  input wire flt_rb_limit;
  input wire flt_rb_interrupted;

  // verilog_format: off
  c_rb_start : cover property (@(posedge clk) disable iff (!rst_n) rb_start);
  c_rb_recovered : cover property (@(posedge clk) disable iff (!rst_n) flt_recovered);
  c_rb_interrupted : cover property (@(posedge clk) flt_rb_interrupted);

  // escalation rules 1, 2, 5, 6 and 10
  c_esc_window : cover property (@(posedge clk) disable iff (!rst_n) flt_rb_window);
  c_esc_limit : cover property (@(posedge clk) disable iff (!rst_n) flt_rb_limit);
  c_esc_record_uncorr : cover property (@(posedge clk) disable iff (!rst_n)
      gate_rec_uncorr && (rec_armed_q || gate_replay_armed));
  c_esc_restore_uncorr : cover property (@(posedge clk) disable iff (!rst_n) restore_uncorr_main || restore_uncorr_check);
  c_esc_record_mismatch : cover property (@(posedge clk) disable iff (!rst_n) gate_replay_mismatch);

  // record errors after the commit
  c_record_uncorr_after_commit : cover property (@(posedge clk) disable iff (!rst_n)
      gate_rec_uncorr && rec_answer_q && !rec_armed_q && !gate_replay_armed && stat_rollback);
  c_record_corr_after_commit : cover property (@(posedge clk) disable iff (!rst_n)
      rec_corr_new && rec_answer_q && !rec_armed_q && !gate_replay_armed);
  // verilog_format: on

endmodule

module cw_gate_cover (
    clk,
    rst_n,
    cfg_split,
    cmp_alarm,
    gate_replay_arm,
    gate_replay_armed,
    gate_replay_wait,
    gate_replay_mismatch,
    gate_rec_retire,
    gate_ckpt_wait,
    rec_valid,
    rec_done,
    rec_write,
    rec_err,
    mst_req_valid,
    mst_req_ready,
    gate_timeout
);

  input wire clk;
  input wire rst_n;
  input wire cfg_split;
  input wire cmp_alarm;
  input wire gate_replay_arm;
  input wire gate_replay_armed;
  input wire gate_replay_wait;
  input wire gate_replay_mismatch;
  input wire gate_rec_retire;
  input wire gate_ckpt_wait;
  input wire rec_valid;
  input wire rec_done;
  input wire rec_write;
  input wire rec_err;
  input wire mst_req_valid;
  input wire mst_req_ready;
  input wire gate_timeout;

  // verilog_format: off
  // the record answers the first device access after a rollback
  c_record_answered : cover property (@(posedge clk) disable iff (!rst_n)
      gate_replay_armed && !gate_replay_arm ##1 !gate_replay_armed && !gate_replay_mismatch);
  c_record_error_load : cover property (@(posedge clk) disable iff (!rst_n)
      gate_replay_armed && !gate_replay_arm && rec_done && rec_err && !rec_write ##1
      !gate_replay_armed && !gate_replay_mismatch);
  c_record_wait : cover property (@(posedge clk) disable iff (!rst_n) gate_replay_wait);
  c_record_retired : cover property (@(posedge clk) disable iff (!rst_n) gate_rec_retire && rec_valid);

  // device accesses
  c_device_ckpt_wait : cover property (@(posedge clk) disable iff (!rst_n) gate_ckpt_wait);
  c_bus_timeout : cover property (@(posedge clk) disable iff (!rst_n) gate_timeout);
  c_bus_timeout_rollback : cover property (@(posedge clk) disable iff (!rst_n)
      gate_timeout && (cmp_alarm || gate_replay_armed));
  c_split_device : cover property (@(posedge clk) disable iff (!rst_n) cfg_split && mst_req_valid && mst_req_ready);
  // verilog_format: on

endmodule

module cw_recovery_cover (
    clk,
    rst_n,
    cmp_alarm,
    main_ret_valid,
    main_ret_trap_kind,
    rb_irq_holdoff
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = 3'd7;
  localparam [AGE_W-1:0] AGE_ALARM = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire cmp_alarm;
  input wire main_ret_valid;
  input wire [CW_TRAP_KIND_W-1:0] main_ret_trap_kind;
  input wire rb_irq_holdoff;

  // cycles since the last interrupt entry and since the alarm rose
  reg [AGE_W-1:0] irq_age_q;
  reg [AGE_W-1:0] alarm_age_q;
  reg alarm_q;

  wire irq_entry = main_ret_valid && (main_ret_trap_kind == CW_TRAP_INTERRUPT);
  wire alarm_rise = cmp_alarm && !alarm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_age_q   <= AGE_MAX;
      alarm_age_q <= AGE_MAX;
      alarm_q     <= 1'b0;
    end else begin
      alarm_q <= cmp_alarm;
      if (irq_entry) begin
        irq_age_q <= {AGE_W{1'b0}};
      end else if (irq_age_q != AGE_MAX) begin
        irq_age_q <= irq_age_q + 1'b1;
      end
      if (alarm_rise) begin
        alarm_age_q <= {AGE_W{1'b0}};
      end else if (alarm_age_q != AGE_MAX) begin
        alarm_age_q <= alarm_age_q + 1'b1;
      end
    end
  end

  // verilog_format: off
  // an interrupt entry from the cycles of the failed compare to the halt, which the alarm discards
  c_alarm_meets_irq : cover property (@(posedge clk) disable iff (!rst_n)
      (alarm_rise && (irq_entry || (irq_age_q < AGE_ALARM))) ||
      (irq_entry && (alarm_age_q < AGE_ALARM)));
  c_irq_holdoff : cover property (@(posedge clk) disable iff (!rst_n) rb_irq_holdoff);
  // verilog_format: on

endmodule

bind cw_fault cw_fault_cover u_fault_cover (
    .clk(clk),
    .por_n(por_n),
    .src_fault(src_all),
    .fault_irq(fault_irq),
    .safe_state(safe_state)
);

bind cw_cmp cw_cmp_cover u_cmp_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_alarm(cmp_alarm),
    .cmp_selftest_busy(cmp_selftest_busy)
);

bind cw_cmp_selftest cw_selftest_cover #(
    .LANES(LANES)
) u_selftest_cover (
    .clk(clk),
    .rst_n(rst_n),
    .st_inject_a(st_inject_a),
    .st_inject_b(st_inject_b),
    .st_round_done(st_round_done)
);

bind cw_ckpt cw_ckpt_cover u_ckpt_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_active(cfg_active),
    .alarm(alarm),
    .gate_live(gate_live),
    .undo_high(undo_high),
    .undo_high_q(undo_high_q),
    .replay_high(replay_high),
    .replay_high_q(replay_high_q),
    .horizon_req(horizon_req),
    .interval_due(interval_due),
    .cause(cause),
    .await_q(await_q),
    .validate(validate),
    .tap_new(tap_new),
    .tap_reuse(tap_reuse),
    .core_tap_data(core_tap_data)
);

bind cw_undo_log cw_undo_cover #(
    .POS_W(POS_W),
    .HIGH (HIGH)
) u_undo_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_active(cfg_active),
    .app_valid(app_valid),
    .app_ready(app_ready),
    .high(high),
    .head(head),
    .unwind_start(unwind_start),
    .unwind_to(unwind_to),
    .err_uncorr(err_uncorr)
);

bind cw_replay_log cw_replay_cover #(
    .POS_W(POS_W)
) u_replay_cover (
    .clk(clk),
    .rst_n(rst_n),
    .record(record),
    .vfy_read(vfy_read),
    .vfy_irq(vfy_irq),
    .vfy_debug(vfy_debug),
    .take_read(take_read),
    .take_event(take_event),
    .event_kind_q(event_kind_q),
    .start(start),
    .start_at_horizon(start_at_horizon),
    .stray(stray),
    .at_horizon(at_horizon),
    .remain_after(remain_after),
    .high(high),
    .full(full),
    .replay_end(replay_end),
    .err_uncorr(err_uncorr)
);

bind cw_rb_ctl cw_rb_cover u_rb_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rb_start(rb_start),
    .restore_uncorr_main(restore_uncorr_main),
    .restore_uncorr_check(restore_uncorr_check),
    .gate_replay_arm(gate_replay_arm),
    .gate_replay_armed(gate_replay_armed),
    .gate_replay_mismatch(gate_replay_mismatch),
    .gate_rec_uncorr(gate_rec_uncorr),
    .rec_corr_new(|rec_corr_new),
    .rec_armed_q(rec_armed_q),
    .rec_answer_q(rec_answer_q),
    .stat_rollback(stat_rollback),
    .flt_recovered(flt_recovered),
    .flt_rb_window(flt_rb_window),
    .flt_rb_limit(flt_rb_limit),
    .flt_rb_interrupted(flt_rb_interrupted)
);

bind cw_gate cw_gate_cover u_gate_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_split(cfg_split),
    .cmp_alarm(cmp_alarm),
    .gate_replay_arm(gate_replay_arm),
    .gate_replay_armed(gate_replay_armed),
    .gate_replay_wait(gate_replay_wait),
    .gate_replay_mismatch(gate_replay_mismatch),
    .gate_rec_retire(gate_rec_retire),
    .gate_ckpt_wait(gate_ckpt_wait),
    .rec_valid(rec_valid),
    .rec_done(rec_done),
    .rec_write(rec_write),
    .rec_err(rec_err),
    .mst_req_valid(mst_req_valid),
    .mst_req_ready(mst_req_ready),
    .gate_timeout(gate_timeout)
);

bind cw_recovery cw_recovery_cover u_recovery_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_alarm(cmp_alarm),
    .main_ret_valid(main_ret_valid),
    .main_ret_trap_kind(main_ret_trap_kind),
    .rb_irq_holdoff(rb_irq_holdoff)
);
