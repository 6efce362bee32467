`timescale 1ns / 1ps

module tb_rb_ctl;

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  localparam REG_DATA_W = 32;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg rst_n;
  reg por_rst_n;

  // inputs
  reg func_quiesce;
  reg cfg_active;
  reg safe_state;
  reg alarm;
  reg main_stat_idle;
  reg main_ret_valid;
  reg vfy_valid;
  reg [CW_STEP_W-1:0] vfy_step;
  reg [CW_STEP_W-1:0] target_step;
  reg [CW_CKPT_TAG_W-1:0] target_serial;
  reg [CW_UNDO_POS_W-1:0] target_undo;
  reg [CW_REPLAY_POS_W-1:0] target_replay;
  reg valid_pulse;
  reg [CW_STEP_W-1:0] valid_step;
  reg unwind_done;
  reg undo_err_corr;
  reg undo_err_uncorr;
  reg [CW_RESTORE_CODE_W-1:0] rst_code;
  reg restore_uncorr_main;
  reg restore_uncorr_check;
  reg replay_end;
  reg replay_mismatch;
  reg replay_err_corr;
  reg replay_err_uncorr;
  reg gate_replay_armed;
  reg gate_rsp_wait;
  reg gate_replay_mismatch;
  reg [CW_REC_WORDS-1:0] gate_rec_single;
  reg [CW_REC_WORDS-1:0] gate_rec_double;
  reg core_parked;

  // outputs
  wire cmp_mask;
  wire stream_stop;
  wire rb_start;
  wire rb_halt;
  wire rb_flush;
  wire rb_stop;
  wire unwind_start;
  wire [CW_UNDO_POS_W-1:0] unwind_to;
  wire [CW_ARCH_IDX_W-1:0] rst_index;
  wire restore_valid;
  wire [CW_ARCH_IDX_W-1:0] restore_index;
  wire [CW_RESTORE_CODE_W-1:0] restore_code;
  wire restore_done;
  wire replay_start;
  wire [CW_REPLAY_POS_W-1:0] replay_from;
  wire [CW_STEP_W-1:0] replay_step;
  wire [CW_STEP_W-1:0] replay_horizon;
  wire horizon_req;
  wire gate_replay_arm;
  wire [CW_CKPT_TAG_W-1:0] gate_replay_tag;
  wire stat_rollback;
  wire stat_recovery_valid;
  wire [REG_DATA_W-1:0] stat_recovery_cycles;
  wire flt_log_corr;
  wire flt_log_uncorr;
  wire flt_recovered;
  wire flt_escalated;
  wire flt_rb_window;
  wire flt_rb_limit;
  wire flt_rb_mismatch;
  wire flt_rb_interrupted;

  cw_rb_ctl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .por_rst_n(por_rst_n),
      .func_quiesce(func_quiesce),
      .cfg_active(cfg_active),
      .safe_state(safe_state),
      .alarm(alarm),
      .cmp_mask(cmp_mask),
      .main_stat_idle(main_stat_idle),
      .main_ret_valid(main_ret_valid),
      .vfy_valid(vfy_valid),
      .vfy_step(vfy_step),
      .stream_stop(stream_stop),
      .rb_start(rb_start),
      .rb_halt(rb_halt),
      .rb_flush(rb_flush),
      .rb_stop(rb_stop),
      .target_step(target_step),
      .target_serial(target_serial),
      .target_undo(target_undo),
      .target_replay(target_replay),
      .valid_pulse(valid_pulse),
      .valid_step(valid_step),
      .unwind_start(unwind_start),
      .unwind_to(unwind_to),
      .unwind_done(unwind_done),
      .undo_err_corr(undo_err_corr),
      .undo_err_uncorr(undo_err_uncorr),
      .rst_index(rst_index),
      .rst_code(rst_code),
      .restore_valid(restore_valid),
      .restore_index(restore_index),
      .restore_code(restore_code),
      .restore_uncorr_main(restore_uncorr_main),
      .restore_uncorr_check(restore_uncorr_check),
      .restore_done(restore_done),
      .replay_start(replay_start),
      .replay_from(replay_from),
      .replay_step(replay_step),
      .replay_horizon(replay_horizon),
      .replay_end(replay_end),
      .replay_mismatch(replay_mismatch),
      .replay_err_corr(replay_err_corr),
      .replay_err_uncorr(replay_err_uncorr),
      .horizon_req(horizon_req),
      .gate_replay_arm(gate_replay_arm),
      .gate_replay_tag(gate_replay_tag),
      .gate_replay_armed(gate_replay_armed),
      .gate_rsp_wait(gate_rsp_wait),
      .gate_replay_mismatch(gate_replay_mismatch),
      .gate_rec_single(gate_rec_single),
      .gate_rec_double(gate_rec_double),
      .core_parked(core_parked),
      .stat_rollback(stat_rollback),
      .stat_recovery_valid(stat_recovery_valid),
      .stat_recovery_cycles(stat_recovery_cycles),
      .flt_log_corr(flt_log_corr),
      .flt_log_uncorr(flt_log_uncorr),
      .flt_recovered(flt_recovered),
      .flt_escalated(flt_escalated),
      .flt_rb_window(flt_rb_window),
      .flt_rb_limit(flt_rb_limit),
      .flt_rb_mismatch(flt_rb_mismatch),
      .flt_rb_interrupted(flt_rb_interrupted)
  );

  // control outputs, one bit each
  wire [21:0] control = {
    cmp_mask,
    stream_stop,
    rb_start,
    rb_halt,
    rb_flush,
    rb_stop,
    unwind_start,
    restore_valid,
    restore_done,
    replay_start,
    horizon_req,
    gate_replay_arm,
    stat_rollback,
    stat_recovery_valid,
    flt_log_corr,
    flt_log_uncorr,
    flt_recovered,
    flt_escalated,
    flt_rb_window,
    flt_rb_limit,
    flt_rb_mismatch,
    flt_rb_interrupted
  };

  // every multi-bit output
  wire [2*CW_STEP_W+2*CW_ARCH_IDX_W+CW_UNDO_POS_W+CW_REPLAY_POS_W+CW_CKPT_TAG_W+
        CW_RESTORE_CODE_W+REG_DATA_W-1:0] fields = {
    unwind_to,
    rst_index,
    restore_index,
    restore_code,
    replay_from,
    replay_step,
    replay_horizon,
    gate_replay_tag,
    stat_recovery_cycles
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      func_quiesce = value;
      cfg_active = value;
      safe_state = value;
      alarm = value;
      main_stat_idle = value;
      main_ret_valid = value;
      vfy_valid = value;
      vfy_step = {CW_STEP_W{value}};
      target_step = {CW_STEP_W{value}};
      target_serial = {CW_CKPT_TAG_W{value}};
      target_undo = {CW_UNDO_POS_W{value}};
      target_replay = {CW_REPLAY_POS_W{value}};
      valid_pulse = value;
      valid_step = {CW_STEP_W{value}};
      unwind_done = value;
      undo_err_corr = value;
      undo_err_uncorr = value;
      rst_code = {CW_RESTORE_CODE_W{value}};
      restore_uncorr_main = value;
      restore_uncorr_check = value;
      replay_end = value;
      replay_mismatch = value;
      replay_err_corr = value;
      replay_err_uncorr = value;
      gate_replay_armed = value;
      gate_rsp_wait = value;
      gate_replay_mismatch = value;
      gate_rec_single = {CW_REC_WORDS{value}};
      gate_rec_double = {CW_REC_WORDS{value}};
      core_parked = value;
    end
  endtask

  integer cycle;
  integer errors;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^control === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d control outputs unknown: %b", phase, cycle, control);
        errors = errors + 1;
      end
      if (^fields === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d multi-bit outputs unknown: %b", phase, cycle, fields);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop starts at x and every input is x until reset is asserted. The
  // inputs take their idle values one cycle before the release.
  initial begin
    errors = 0;
    clk = 1'b0;
    rst_n = 1'bx;
    por_rst_n = 1'bx;
    set_inputs(1'bx);
    repeat (2) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-xstart: control outputs known before reset, the netlist did not start from x");
      errors = errors + 1;
    end

    rst_n = 1'b0;
    por_rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES - 1) begin
        set_inputs(1'b0);
        cfg_active = 1'b1;
      end
    end

    por_rst_n = 1'b1;
    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_rb_ctl PASS, every output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_rb_ctl FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
