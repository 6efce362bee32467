module cw_recovery (
    clk,
    rst_n,
    por_rst_n,
    func_quiesce,
    cfg_split,
    cfg_ckpt_interval,
    cfg_boot_addr,
    safe_state,
    cmp_alarm,
    cmp_mask,
    main_ret_valid,
    main_ret_step,
    main_ret_input_read,
    main_ret_trap_kind,
    main_ret_trap_cause,
    main_stat_idle,
    main_stat_wfi,
    main_ckpt_hold,
    main_ckpt_tap_valid,
    main_ckpt_tap_data,
    cmp_ret_valid,
    cmp_ret_insn,
    cmp_ret_step,
    cmp_ret_rd,
    cmp_ret_rd_we,
    cmp_ret_rd_data,
    cmp_ret_input_read,
    cmp_ret_trap_kind,
    cmp_ret_trap_cause,
    rb_halt,
    rb_flush,
    rb_ckpt_req,
    rb_input_hold,
    rb_irq_holdoff,
    rb_replay_active,
    rb_replay_event_valid,
    rb_replay_event_step,
    rb_replay_event_kind,
    rb_replay_event_cause,
    rb_replay_read_valid,
    rb_replay_read_value,
    rb_restore_valid,
    rb_restore_index,
    rb_restore_code,
    restore_uncorr_main,
    restore_uncorr_check,
    gate_ckpt_req,
    gate_ckpt_done,
    gate_ckpt_tag,
    gate_ckpt_wait,
    core_parked,
    gate_rec_retire,
    gate_replay_arm,
    gate_replay_tag,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rsp_wait,
    gate_rec_valid,
    gate_rec_tag,
    gate_rec_single,
    gate_rec_double,
    undo_valid,
    undo_addr,
    undo_data,
    undo_ready,
    unwind_valid,
    unwind_addr,
    unwind_data,
    unwind_ready,
    stat_rollback,
    stat_replay,
    stat_ckpt_valid,
    stat_ckpt_hold,
    stat_recovery_valid,
    stat_recovery_cycles,
    flt_log_corr,
    flt_log_uncorr,
    flt_recovered,
    flt_escalated,
    flt_rb_window,
    flt_rb_limit,
    flt_rb_mismatch,
    flt_rb_interrupted,
    cfg_triple,
    cmp_third_alarm,
    cmp_third_mask,
    cmp_vote_main,
    cmp_vote_check,
    cmp_vote_split,
    rb_freeze_third,
    rb_freeze_check,
    rb_tap_donor,
    rb_donor_sel,
    donor_tap_valid,
    donor_tap_data,
    donor_ret_valid,
    donor_ret_step,
    donor_ret_rd,
    donor_ret_rd_we,
    donor_ret_rd_data,
    main_sig_value,
    check_sig_value,
    third_sig_value,
    main_sig_d2,
    main_sig_d4,
    check_sig_d2,
    restore_uncorr_third,
    stat_forward,
    stat_forward_minority,
    stat_forward_fallback,
    stat_forward_event,
    stat_fallback_event,
    flt_forward,
    flt_alarm_third
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  `include "cw_regmap.vh"

  parameter UNDO_DEPTH = CW_UNDO_DEPTH;
  parameter UNDO_HIGH = CW_UNDO_HIGH;
  parameter UNDO_POS_W = CW_UNDO_POS_W;
  parameter REPLAY_DEPTH = CW_REPLAY_DEPTH;
  parameter REPLAY_HIGH = CW_REPLAY_HIGH;
  parameter REPLAY_POS_W = CW_REPLAY_POS_W;
  parameter RB_LIMIT = CW_RB_LIMIT;
  parameter RB_COUNT_W = CW_RB_COUNT_W;
  parameter TRIPLE = 1;

  // restored words and their data bits, reduced only by the formal bench
  parameter RESTORE_WORDS = CW_ARCH_WORDS;
  parameter RESTORE_DATA_W = CW_XLEN;

  localparam REG_DATA_W = CW_REG_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;
  input wire func_quiesce;

  // configuration
  input wire cfg_split;
  input wire [REG_DATA_W-1:0] cfg_ckpt_interval;
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire safe_state;

  // comparator, alarm high in cycle t+4 for a divergent output of cycle t
  input wire cmp_alarm;
  output wire cmp_mask;

  // main core retire port and status, undelayed
  input wire main_ret_valid;
  input wire [CW_STEP_W-1:0] main_ret_step;
  input wire main_ret_input_read;
  input wire [CW_TRAP_KIND_W-1:0] main_ret_trap_kind;
  input wire [CW_CAUSE_W-1:0] main_ret_trap_cause;
  input wire main_stat_idle;
  input wire main_stat_wfi;
  input wire main_ckpt_hold;
  input wire main_ckpt_tap_valid;
  input wire [CW_TAP_W-1:0] main_ckpt_tap_data;

  // main core retire port at the comparator, two cycles after the core
  input wire cmp_ret_valid;
  input wire [CW_INSN_W-1:0] cmp_ret_insn;
  input wire [CW_STEP_W-1:0] cmp_ret_step;
  input wire [CW_REG_IDX_W-1:0] cmp_ret_rd;
  input wire cmp_ret_rd_we;
  input wire [CW_XLEN-1:0] cmp_ret_rd_data;
  input wire cmp_ret_input_read;
  input wire [CW_TRAP_KIND_W-1:0] cmp_ret_trap_kind;
  input wire [CW_CAUSE_W-1:0] cmp_ret_trap_cause;

  // main core control, the top delays each of these to the checker
  output wire rb_halt;
  output wire rb_flush;
  output wire rb_ckpt_req;
  output wire rb_input_hold;
  output wire rb_irq_holdoff;
  output wire rb_replay_active;
  output wire rb_replay_event_valid;
  output wire [CW_STEP_W-1:0] rb_replay_event_step;
  output wire [CW_REPLAY_KIND_W-1:0] rb_replay_event_kind;
  output wire [CW_CAUSE_W-1:0] rb_replay_event_cause;
  output wire rb_replay_read_valid;
  output wire [CW_XLEN-1:0] rb_replay_read_value;

  // restore words as codewords, decoded by the top once for each core
  output wire rb_restore_valid;
  output wire [CW_ARCH_IDX_W-1:0] rb_restore_index;
  output wire [CW_RESTORE_CODE_W-1:0] rb_restore_code;
  input wire restore_uncorr_main;
  input wire restore_uncorr_check;

  // commit gate
  input wire gate_ckpt_req;
  output wire gate_ckpt_done;
  output wire [CW_CKPT_TAG_W-1:0] gate_ckpt_tag;
  input wire gate_ckpt_wait;
  input wire core_parked;
  output wire gate_rec_retire;
  output wire gate_replay_arm;
  output wire [CW_CKPT_TAG_W-1:0] gate_replay_tag;
  input wire gate_replay_armed;
  input wire gate_replay_mismatch;
  input wire gate_rsp_wait;
  input wire gate_rec_valid;
  input wire [CW_CKPT_TAG_W-1:0] gate_rec_tag;
  input wire [CW_REC_WORDS-1:0] gate_rec_single;
  input wire [CW_REC_WORDS-1:0] gate_rec_double;

  // dtcm old-data tap and unwind writes
  input wire undo_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr;
  input wire [CW_TCM_DATA_W-1:0] undo_data;
  output wire undo_ready;
  output wire unwind_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  output wire [CW_TCM_DATA_W-1:0] unwind_data;
  input wire unwind_ready;

  // register block status
  output wire stat_rollback;
  output wire stat_replay;
  output wire stat_ckpt_valid;
  output wire stat_ckpt_hold;
  output wire stat_recovery_valid;
  output wire [REG_DATA_W-1:0] stat_recovery_cycles;

  // fault sources, functional domain except the interrupted rollback
  output wire flt_log_corr;
  output wire flt_log_uncorr;
  output wire flt_recovered;
  output wire flt_escalated;
  output wire flt_rb_window;
  output wire flt_rb_limit;
  output wire flt_rb_mismatch;
  output wire flt_rb_interrupted;

  // triple-core mode, vote and donor of the lockstep pair
  input wire cfg_triple;
  input wire cmp_third_alarm;
  output wire cmp_third_mask;
  input wire cmp_vote_main;
  input wire cmp_vote_check;
  input wire cmp_vote_split;
  output wire rb_freeze_third;
  output wire rb_freeze_check;
  output wire rb_tap_donor;
  output wire rb_donor_sel;
  input wire donor_tap_valid;
  input wire [CW_TAP_W-1:0] donor_tap_data;
  input wire donor_ret_valid;
  input wire [CW_STEP_W-1:0] donor_ret_step;
  input wire [CW_REG_IDX_W-1:0] donor_ret_rd;
  input wire donor_ret_rd_we;
  input wire [CW_XLEN-1:0] donor_ret_rd_data;
  input wire [CW_XLEN-1:0] main_sig_value;
  input wire [CW_XLEN-1:0] check_sig_value;
  input wire [CW_XLEN-1:0] third_sig_value;
  input wire [CW_XLEN-1:0] main_sig_d2;
  input wire [CW_XLEN-1:0] main_sig_d4;
  input wire [CW_XLEN-1:0] check_sig_d2;
  input wire restore_uncorr_third;

  // forward recovery status and fault sources
  output wire stat_forward;
  output wire [1:0] stat_forward_minority;
  output wire [2:0] stat_forward_fallback;
  output wire stat_forward_event;
  output wire stat_fallback_event;
  output wire flt_forward;
  output wire flt_alarm_third;

  reg vfy_valid_q;
  reg [CW_INSN_W-1:0] vfy_insn_q;
  reg [CW_STEP_W-1:0] vfy_step_q;
  reg [CW_REG_IDX_W-1:0] vfy_rd_q;
  reg vfy_rd_we_q;
  reg [CW_XLEN-1:0] vfy_rd_data_q;
  reg vfy_input_read_q;
  reg [CW_TRAP_KIND_W-1:0] vfy_trap_kind_q;
  reg [CW_CAUSE_W-1:0] vfy_trap_cause_q;

  reg late_valid_q;
  reg [CW_INSN_W-1:0] late_insn_q;
  reg [CW_STEP_W-1:0] late_step_q;
  reg [CW_REG_IDX_W-1:0] late_rd_q;
  reg late_rd_we_q;
  reg [CW_XLEN-1:0] late_rd_data_q;
  reg late_input_read_q;
  reg [CW_TRAP_KIND_W-1:0] late_trap_kind_q;
  reg [CW_CAUSE_W-1:0] late_trap_cause_q;

  wire cfg_active;
  wire stream_stop;
  wire vfy_valid;
  wire vfy_trap;

  wire rb_start;
  wire rb_stop;
  wire horizon_req;
  wire undo_high;
  wire replay_high;
  wire replay_full;
  wire replay_last;
  wire replay_hold;
  wire [UNDO_POS_W-1:0] undo_head;
  wire [REPLAY_POS_W-1:0] replay_vpos;
  wire valid_pulse;
  wire [CW_STEP_W-1:0] valid_step;
  wire [UNDO_POS_W-1:0] valid_undo;
  wire [REPLAY_POS_W-1:0] valid_replay;
  wire [CW_STEP_W-1:0] target_step;
  wire [CW_CKPT_TAG_W-1:0] target_serial;
  wire [UNDO_POS_W-1:0] target_undo;
  wire [REPLAY_POS_W-1:0] target_replay;
  wire [CW_ARCH_IDX_W-1:0] rst_index;
  wire [CW_RESTORE_CODE_W-1:0] rst_code;
  wire restore_done;

  // target words and tag go straight to their users
  assign rb_restore_code = rst_code;
  assign gate_replay_tag = target_serial;

  wire unwind_start;
  wire [UNDO_POS_W-1:0] unwind_to;
  wire unwind_busy;
  wire unwind_done;
  wire undo_err_corr;
  wire undo_err_uncorr;

  wire replay_start;
  wire [CW_STEP_W-1:0] replay_horizon;
  wire replay_end;
  wire replay_mismatch;
  wire replay_err_corr;
  wire replay_err_uncorr;

  wire stream_extend;
  wire vfy_late;
  wire fwd_mark;
  wire fwd_third;
  wire [UNDO_POS_W-1:0] fwd_pos;
  wire fwd_suspect;
  wire fwd_validate;
  wire fwd_drop;
  wire [CW_STEP_W-1:0] fwd_step;
  wire [UNDO_POS_W-1:0] fwd_target_undo;

  // split mode leaves every recovery unit idle
  assign cfg_active = !cfg_split;

  // verified stream, the comparator's retire port taken two cycles further to t+4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_insn_q <= {CW_INSN_W{1'b0}};
      late_step_q <= {CW_STEP_W{1'b0}};
      late_rd_q <= {CW_REG_IDX_W{1'b0}};
      late_rd_we_q <= 1'b0;
      late_rd_data_q <= {CW_XLEN{1'b0}};
      late_input_read_q <= 1'b0;
      late_trap_kind_q <= CW_TRAP_NONE;
      late_trap_cause_q <= {CW_CAUSE_W{1'b0}};
      vfy_valid_q <= 1'b0;
      vfy_insn_q <= {CW_INSN_W{1'b0}};
      vfy_step_q <= {CW_STEP_W{1'b0}};
      vfy_rd_q <= {CW_REG_IDX_W{1'b0}};
      vfy_rd_we_q <= 1'b0;
      vfy_rd_data_q <= {CW_XLEN{1'b0}};
      vfy_input_read_q <= 1'b0;
      vfy_trap_kind_q <= CW_TRAP_NONE;
      vfy_trap_cause_q <= {CW_CAUSE_W{1'b0}};
    end else begin
      late_valid_q <= cmp_ret_valid && cfg_active;
      late_insn_q <= cmp_ret_insn;
      late_step_q <= cmp_ret_step;
      late_rd_q <= cmp_ret_rd;
      late_rd_we_q <= cmp_ret_rd_we;
      late_rd_data_q <= cmp_ret_rd_data;
      late_input_read_q <= cmp_ret_input_read;
      late_trap_kind_q <= cmp_ret_trap_kind;
      late_trap_cause_q <= cmp_ret_trap_cause;
      vfy_valid_q <= late_valid_q;
      vfy_insn_q <= late_insn_q;
      vfy_step_q <= late_step_q;
      vfy_rd_q <= late_rd_q;
      vfy_rd_we_q <= late_rd_we_q;
      vfy_rd_data_q <= late_rd_data_q;
      vfy_input_read_q <= late_input_read_q;
      vfy_trap_kind_q <= late_trap_kind_q;
      vfy_trap_cause_q <= late_trap_cause_q;
    end
  end

  // the stream stops at the first failed compare and restarts after the restore
  assign vfy_valid = vfy_valid_q && !cmp_alarm && !stream_stop;
  assign vfy_trap  = (vfy_trap_kind_q != CW_TRAP_NONE);

  // after a third-core alarm the shadow alone takes the retirements compared up to that cycle
  assign vfy_late  = vfy_valid_q && stream_extend && !cmp_alarm;

  // checkpoint engine and register shadow
  cw_ckpt #(
      .UNDO_POS_W  (UNDO_POS_W),
      .REPLAY_POS_W(REPLAY_POS_W),
      .WORDS       (RESTORE_WORDS),
      .DATA_W      (RESTORE_DATA_W),
      .TRIPLE      (TRIPLE)
  ) u_ckpt (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_active       (cfg_active),
      .cfg_interval     (cfg_ckpt_interval),
      .cfg_boot_addr    (cfg_boot_addr),
      .alarm            (cmp_alarm),
      .gate_ckpt_req    (gate_ckpt_req),
      .undo_high        (undo_high),
      .replay_high      (replay_high),
      .horizon_req      (horizon_req),
      .core_ckpt_req    (rb_ckpt_req),
      .core_hold        (main_ckpt_hold),
      .core_tap_valid   (main_ckpt_tap_valid),
      .core_tap_data    (main_ckpt_tap_data),
      .gate_ckpt_wait   (gate_ckpt_wait),
      .vfy_valid        (vfy_valid),
      .vfy_trap         (vfy_trap),
      .vfy_rd           (vfy_rd_q),
      .vfy_rd_we        (vfy_rd_we_q),
      .vfy_rd_data      (vfy_rd_data_q),
      .undo_head        (undo_head),
      .replay_vpos      (replay_vpos),
      .valid_pulse      (valid_pulse),
      .valid_step       (valid_step),
      .valid_undo       (valid_undo),
      .valid_replay     (valid_replay),
      .gate_ckpt_done   (gate_ckpt_done),
      .gate_ckpt_tag    (gate_ckpt_tag),
      .rb_start         (rb_start),
      .target_step      (target_step),
      .target_serial    (target_serial),
      .target_undo      (target_undo),
      .target_replay    (target_replay),
      .rst_index        (rst_index),
      .rst_code         (rst_code),
      .rb_restore_done  (restore_done),
      .stat_ckpt_valid  (stat_ckpt_valid),
      .stat_ckpt_hold   (stat_ckpt_hold),
      .vfy_late         (vfy_late),
      .fwd_tap          (rb_tap_donor),
      .fwd_validate     (fwd_validate),
      .fwd_drop         (fwd_drop),
      .donor_tap_valid  (donor_tap_valid),
      .donor_tap_data   (donor_tap_data),
      .donor_ret_valid  (donor_ret_valid),
      .donor_ret_rd     (donor_ret_rd),
      .donor_ret_rd_we  (donor_ret_rd_we),
      .donor_ret_rd_data(donor_ret_rd_data),
      .fwd_undo         (fwd_pos),
      .fwd_step         (fwd_step),
      .fwd_target_undo  (fwd_target_undo)
  );

  // undo log
  cw_undo_log #(
      .DEPTH (UNDO_DEPTH),
      .HIGH  (UNDO_HIGH),
      .POS_W (UNDO_POS_W),
      .TRIPLE(TRIPLE)
  ) u_undo (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_active     (cfg_active),
      .app_valid      (undo_valid),
      .app_addr       (undo_addr),
      .app_data       (undo_data),
      .app_ready      (undo_ready),
      .head           (undo_head),
      .high           (undo_high),
      .free_valid     (valid_pulse),
      .free_pos       (valid_undo),
      .unwind_start   (unwind_start),
      .unwind_stop    (rb_stop),
      .unwind_to      (unwind_to),
      .unwind_busy    (unwind_busy),
      .unwind_done    (unwind_done),
      .tcm_valid      (unwind_valid),
      .tcm_addr       (unwind_addr),
      .tcm_data       (unwind_data),
      .tcm_ready      (unwind_ready),
      .err_corr       (undo_err_corr),
      .err_uncorr     (undo_err_uncorr),
      .ret_valid      (main_ret_valid),
      .fwd_mark       (fwd_mark),
      .fwd_third      (fwd_third),
      .fwd_donor_event(donor_ret_valid),
      .fwd_pos        (fwd_pos),
      .fwd_suspect    (fwd_suspect)
  );

  // replay log
  cw_replay_log #(
      .DEPTH(REPLAY_DEPTH),
      .HIGH (REPLAY_HIGH),
      .POS_W(REPLAY_POS_W)
  ) u_replay (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_active    (cfg_active),
      .ret_valid     (main_ret_valid),
      .ret_step      (main_ret_step),
      .ret_input_read(main_ret_input_read),
      .ret_trap_kind (main_ret_trap_kind),
      .ret_trap_cause(main_ret_trap_cause),
      .rb_start      (rb_start),
      .vfy_valid     (vfy_valid),
      .vfy_step      (vfy_step_q),
      .vfy_insn      (vfy_insn_q),
      .vfy_input_read(vfy_input_read_q),
      .vfy_trap_kind (vfy_trap_kind_q),
      .vfy_trap_cause(vfy_trap_cause_q),
      .vfy_rd_data   (vfy_rd_data_q),
      .high          (replay_high),
      .full          (replay_full),
      .vpos          (replay_vpos),
      .free_valid    (valid_pulse),
      .free_pos      (valid_replay),
      .replay_start  (replay_start),
      .replay_stop   (rb_stop),
      .replay_from   (target_replay),
      .replay_step   (target_step),
      .replay_horizon(replay_horizon),
      .replay_active (rb_replay_active),
      .replay_last   (replay_last),
      .event_valid   (rb_replay_event_valid),
      .event_step    (rb_replay_event_step),
      .event_kind    (rb_replay_event_kind),
      .event_cause   (rb_replay_event_cause),
      .read_valid    (rb_replay_read_valid),
      .read_value    (rb_replay_read_value),
      .replay_end    (replay_end),
      .mismatch      (replay_mismatch),
      .err_corr      (replay_err_corr),
      .err_uncorr    (replay_err_uncorr)
  );

  // rollback controller
  cw_rb_ctl #(
      .UNDO_POS_W(UNDO_POS_W),
      .LIMIT     (RB_LIMIT),
      .COUNT_W   (RB_COUNT_W),
      .WORDS     (RESTORE_WORDS),
      .TRIPLE    (TRIPLE)
  ) u_rb_ctl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .por_rst_n            (por_rst_n),
      .func_quiesce         (func_quiesce),
      .cfg_active           (cfg_active),
      .safe_state           (safe_state),
      .alarm                (cmp_alarm),
      .cmp_mask             (cmp_mask),
      .main_stat_idle       (main_stat_idle),
      .main_stat_wfi        (main_stat_wfi),
      .main_ret_valid       (main_ret_valid),
      .vfy_valid            (vfy_valid),
      .vfy_step             (vfy_step_q),
      .stream_stop          (stream_stop),
      .rb_start             (rb_start),
      .rb_halt              (rb_halt),
      .rb_flush             (rb_flush),
      .rb_stop              (rb_stop),
      .target_step          (target_step),
      .target_undo          (target_undo),
      .valid_pulse          (valid_pulse),
      .valid_step           (valid_step),
      .unwind_start         (unwind_start),
      .unwind_to            (unwind_to),
      .unwind_done          (unwind_done),
      .undo_err_corr        (undo_err_corr),
      .undo_err_uncorr      (undo_err_uncorr),
      .rst_index            (rst_index),
      .rst_code             (rst_code),
      .restore_valid        (rb_restore_valid),
      .restore_index        (rb_restore_index),
      .restore_uncorr_main  (restore_uncorr_main),
      .restore_uncorr_check (restore_uncorr_check),
      .restore_done         (restore_done),
      .replay_start         (replay_start),
      .replay_active        (rb_replay_active),
      .replay_horizon       (replay_horizon),
      .replay_end           (replay_end),
      .replay_mismatch      (replay_mismatch),
      .replay_err_corr      (replay_err_corr),
      .replay_err_uncorr    (replay_err_uncorr),
      .horizon_req          (horizon_req),
      .gate_replay_arm      (gate_replay_arm),
      .gate_replay_armed    (gate_replay_armed),
      .gate_replay_mismatch (gate_replay_mismatch),
      .gate_rec_single      (gate_rec_single),
      .gate_rec_double      (gate_rec_double),
      .gate_rsp_wait        (gate_rsp_wait),
      .core_parked          (core_parked),
      .stat_rollback        (stat_rollback),
      .stat_recovery_valid  (stat_recovery_valid),
      .stat_recovery_cycles (stat_recovery_cycles),
      .flt_log_corr         (flt_log_corr),
      .flt_log_uncorr       (flt_log_uncorr),
      .flt_recovered        (flt_recovered),
      .flt_escalated        (flt_escalated),
      .flt_rb_window        (flt_rb_window),
      .flt_rb_limit         (flt_rb_limit),
      .flt_rb_mismatch      (flt_rb_mismatch),
      .flt_rb_interrupted   (flt_rb_interrupted),
      .cfg_triple           (cfg_triple),
      .third_alarm          (cmp_third_alarm),
      .vote_main            (cmp_vote_main),
      .vote_check           (cmp_vote_check),
      .vote_split           (cmp_vote_split),
      .cmp_third_mask       (cmp_third_mask),
      .stream_extend        (stream_extend),
      .rb_freeze_third      (rb_freeze_third),
      .rb_freeze_check      (rb_freeze_check),
      .rb_donor_sel         (rb_donor_sel),
      .rb_tap_donor         (rb_tap_donor),
      .fwd_mark             (fwd_mark),
      .fwd_third            (fwd_third),
      .fwd_suspect          (fwd_suspect),
      .fwd_validate         (fwd_validate),
      .fwd_drop             (fwd_drop),
      .fwd_step             (fwd_step),
      .fwd_target_undo      (fwd_target_undo),
      .main_sig_value       (main_sig_value),
      .check_sig_value      (check_sig_value),
      .third_sig_value      (third_sig_value),
      .main_sig_d2          (main_sig_d2),
      .main_sig_d4          (main_sig_d4),
      .check_sig_d2         (check_sig_d2),
      .restore_uncorr_third (restore_uncorr_third),
      .stat_forward         (stat_forward),
      .stat_forward_minority(stat_forward_minority),
      .stat_forward_fallback(stat_forward_fallback),
      .stat_forward_event   (stat_forward_event),
      .stat_fallback_event  (stat_fallback_event),
      .flt_forward          (flt_forward),
      .flt_alarm_third      (flt_alarm_third)
  );

  // core holds, a validation retires the gate record
  // replayed events take no new entry, so a full log holds nothing during replay except in the
  // cycle of its last retirement, when the instruction behind it can already be in writeback
  assign replay_hold = replay_full && (!rb_replay_active || (replay_last && main_ret_valid));
  assign rb_input_hold = replay_hold;
  assign rb_irq_holdoff = gate_replay_armed || replay_hold;
  assign stat_replay = rb_replay_active;
  assign gate_rec_retire = valid_pulse;

  // the donor's step count is checked against its tap by the bound checker only
  wire unused_inputs = &{1'b0, gate_rec_valid, gate_rec_tag, unwind_busy, donor_ret_step};

endmodule
