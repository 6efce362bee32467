module cw_rb_ctl (
    clk,
    rst_n,
    por_rst_n,
    func_quiesce,
    cfg_active,
    safe_state,
    alarm,
    cmp_mask,
    main_stat_idle,
    main_stat_wfi,
    main_ret_valid,
    vfy_valid,
    vfy_step,
    stream_stop,
    rb_start,
    rb_halt,
    rb_flush,
    rb_stop,
    target_step,
    target_undo,
    valid_pulse,
    valid_step,
    unwind_start,
    unwind_to,
    unwind_done,
    undo_err_corr,
    undo_err_uncorr,
    rst_index,
    rst_code,
    restore_valid,
    restore_index,
    restore_uncorr_main,
    restore_uncorr_check,
    restore_done,
    replay_start,
    replay_active,
    replay_horizon,
    replay_end,
    replay_mismatch,
    replay_err_corr,
    replay_err_uncorr,
    horizon_req,
    gate_replay_arm,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rec_single,
    gate_rec_double,
    gate_rsp_wait,
    core_parked,
    stat_rollback,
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
    third_alarm,
    vote_main,
    vote_check,
    vote_split,
    cmp_third_mask,
    stream_extend,
    rb_freeze_third,
    rb_freeze_check,
    rb_donor_sel,
    rb_tap_donor,
    fwd_mark,
    fwd_third,
    fwd_suspect,
    fwd_validate,
    fwd_drop,
    fwd_step,
    fwd_target_undo,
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

  parameter UNDO_POS_W = CW_UNDO_POS_W;
  parameter LIMIT = CW_RB_LIMIT;
  parameter COUNT_W = CW_RB_COUNT_W;
  parameter WORDS = CW_ARCH_WORDS;
  parameter TRIPLE = 1;

  localparam REG_DATA_W = CW_REG_DATA_W;
  localparam [COUNT_W-1:0] COUNT_LIMIT = LIMIT;

  // sequence states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_HALT = 3'd1;
  localparam [STATE_W-1:0] ST_RESTORE = 3'd2;
  localparam [STATE_W-1:0] ST_SETUP = 3'd3;
  localparam [STATE_W-1:0] ST_RESUME = 3'd4;
  localparam [STATE_W-1:0] ST_WINDOW = 3'd5;
  localparam [STATE_W-1:0] ST_STOP = 3'd6;

  // the tcm delivers the old-data tap of an accepted store a few cycles after the flush
  localparam DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 3'd4;

  // Before the flush, delay_q counts the halted cycles: the core is halted from the alarm cycle T,
  // so it reads k in cycle T+k, and a flush decided in that cycle is pulsed in T+k+1.

  // a parked device access or a store waiting for an undo entry keeps the core busy, so the
  // flush goes ahead after this many halted cycles
  localparam [DRAIN_W-1:0] PARK_CYCLES = 3'd4;

  // the flush goes ahead after this many halted cycles even without idle, because a flipped
  // pipeline flop can keep the core from ever reporting it and every accepted tcm access has
  // completed by then
  localparam [DRAIN_W-1:0] FLUSH_LIMIT = 3'd7;
  localparam [DRAIN_W-1:0] HALTED_ONE = 3'd1;

  // restore words are decoded in the top, the checker copy two cycles later through the skew and
  // the third core's two cycles after that
  localparam [DRAIN_W-1:0] DECODE_CYCLES = 3'd4;
  localparam [DRAIN_W-1:0] DECODE_CYCLES_TRIPLE = 3'd6;

  // restored signatures in the second cycle after each core's last word, counted down to the
  // third core's
  localparam [DRAIN_W-1:0] SIG_MAIN_DELAY = 3'd4;
  localparam [DRAIN_W-1:0] SIG_CHECK_DELAY = 3'd2;
  localparam [CW_ARCH_IDX_W:0] ROTATE_SPAN = CW_XLEN;

  // forward decision cycles after the alarm
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MASK = 3'd1;
  localparam [AGE_W-1:0] AGE_DECIDE = 3'd2;
  localparam [AGE_W-1:0] AGE_TAP = 3'd3;
  localparam [AGE_W-1:0] AGE_RELEASE = 3'd4;

  // minority and fallback codes of FORWARD_STATUS
  localparam MINORITY_W = 2;
  localparam [MINORITY_W-1:0] MINORITY_MAIN = 2'd0;
  localparam [MINORITY_W-1:0] MINORITY_CHECK = 2'd1;
  localparam [MINORITY_W-1:0] MINORITY_THIRD = 2'd2;
  localparam FALLBACK_W = 3;
  localparam [FALLBACK_W-1:0] FALLBACK_NO_MAJORITY = 3'd1;
  localparam [FALLBACK_W-1:0] FALLBACK_BOTH = 3'd2;
  localparam [FALLBACK_W-1:0] FALLBACK_SPLIT = 3'd3;
  localparam [FALLBACK_W-1:0] FALLBACK_SIGNATURE = 3'd4;
  localparam [FALLBACK_W-1:0] FALLBACK_DTCM = 3'd5;

  // the replay log fetches its first entry before the core resumes
  localparam [DRAIN_W-1:0] SETTLE_CYCLES = 3'd2;

  localparam [CW_ARCH_IDX_W-1:0] LAST_WORD = WORDS - 1;
  localparam [CW_REC_WORDS-1:0] REC_REQ_WORD = {{(CW_REC_WORDS - 1) {1'b0}}, 1'b1} << CW_REC_REQ;
  localparam [CW_STEP_W-1:0] STEP_ONE = {{(CW_STEP_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;
  input wire func_quiesce;
  input wire cfg_active;
  input wire safe_state;

  // comparator
  input wire alarm;
  output wire cmp_mask;

  // main core
  input wire main_stat_idle;
  input wire main_stat_wfi;
  input wire main_ret_valid;

  // verified stream
  input wire vfy_valid;
  input wire [CW_STEP_W-1:0] vfy_step;
  output wire stream_stop;

  // core control
  output wire rb_start;
  output wire rb_halt;
  output reg rb_flush;
  output wire rb_stop;

  // checkpoint engine
  input wire [CW_STEP_W-1:0] target_step;
  input wire [UNDO_POS_W-1:0] target_undo;
  input wire valid_pulse;
  input wire [CW_STEP_W-1:0] valid_step;

  // undo log
  output reg unwind_start;
  output wire [UNDO_POS_W-1:0] unwind_to;
  input wire unwind_done;
  input wire undo_err_corr;
  input wire undo_err_uncorr;

  // restore
  output wire [CW_ARCH_IDX_W-1:0] rst_index;
  input wire [CW_RESTORE_CODE_W-1:0] rst_code;
  output reg restore_valid;
  output reg [CW_ARCH_IDX_W-1:0] restore_index;
  input wire restore_uncorr_main;
  input wire restore_uncorr_check;
  output reg restore_done;

  // replay log
  output reg replay_start;
  input wire replay_active;
  output wire [CW_STEP_W-1:0] replay_horizon;
  input wire replay_end;
  input wire replay_mismatch;
  input wire replay_err_corr;
  input wire replay_err_uncorr;
  output reg horizon_req;

  // commit gate
  output wire gate_replay_arm;
  input wire gate_replay_armed;
  input wire gate_replay_mismatch;
  input wire [CW_REC_WORDS-1:0] gate_rec_single;
  input wire [CW_REC_WORDS-1:0] gate_rec_double;
  input wire gate_rsp_wait;
  input wire core_parked;

  // status and fault reports
  output wire stat_rollback;
  output reg stat_recovery_valid;
  output reg [REG_DATA_W-1:0] stat_recovery_cycles;
  output reg flt_log_corr;
  output reg flt_log_uncorr;
  output reg flt_recovered;
  output reg flt_escalated;
  output reg flt_rb_window;
  output reg flt_rb_limit;
  output reg flt_rb_mismatch;
  output wire flt_rb_interrupted;

  // triple-core mode
  input wire cfg_triple;
  input wire third_alarm;
  input wire vote_main;
  input wire vote_check;
  input wire vote_split;
  output wire cmp_third_mask;
  output wire stream_extend;
  output wire rb_freeze_third;
  output wire rb_freeze_check;
  output wire rb_donor_sel;
  output wire rb_tap_donor;
  output wire fwd_mark;
  output wire fwd_third;
  input wire fwd_suspect;
  output wire fwd_validate;
  output wire fwd_drop;
  input wire [CW_STEP_W-1:0] fwd_step;
  input wire [UNDO_POS_W-1:0] fwd_target_undo;
  input wire [CW_XLEN-1:0] main_sig_value;
  input wire [CW_XLEN-1:0] check_sig_value;
  input wire [CW_XLEN-1:0] third_sig_value;
  input wire [CW_XLEN-1:0] main_sig_d2;
  input wire [CW_XLEN-1:0] main_sig_d4;
  input wire [CW_XLEN-1:0] check_sig_d2;
  input wire restore_uncorr_third;
  output wire stat_forward;
  output reg [MINORITY_W-1:0] stat_forward_minority;
  output reg [FALLBACK_W-1:0] stat_forward_fallback;
  output reg stat_forward_event;
  output reg stat_fallback_event;
  output reg flt_forward;
  output wire flt_alarm_third;

  reg [STATE_W-1:0] rb_state_q;
  reg [CW_STEP_W-1:0] horizon_live_q;
  reg [CW_STEP_W-1:0] horizon_q;
  reg past_horizon_q;
  reg mask_q;
  reg stop_q;
  reg flushed_q;
  reg [DRAIN_W-1:0] delay_q;
  reg [COUNT_W-1:0] count_q;
  reg unwind_busy_q;
  reg restore_busy_q;
  reg [CW_ARCH_IDX_W-1:0] word_q;
  reg setup_first_q;
  reg rec_armed_q;
  reg rec_answer_q;
  reg rec_read_q;
  reg [CW_REC_WORDS-1:0] rec_corr_seen_q;
  reg record_arm_q;
  reg open_q;

  reg start_q;
  reg fwd_q;
  reg kind_third_q;
  reg [AGE_W-1:0] age_q;
  reg freeze_q;
  reg extend_q;
  reg [MINORITY_W-1:0] minority_q;
  reg sig_pending_q;
  reg sig_main_ok_q;
  reg sig_check_ok_q;
  reg sig_third_ok_q;
  reg sig_point_ok_q;
  reg [CW_XLEN-1:0] sig_point_q;
  reg [CW_XLEN-1:0] sig_point_check_q;
  reg sig_word_valid_q;
  reg [CW_ARCH_IDX_W-1:0] sig_index_q;
  reg [CW_XLEN-1:0] sig_word_q;
  reg [CW_XLEN-1:0] sig_fold_q;

  wire busy;
  wire start;
  wire in_sequence;
  wire triple;
  wire third_live;
  wire start_forward;
  wire start_third;
  wire decide;
  wire vote_main_only;
  wire vote_check_only;
  wire fall_both;
  wire fall_pair;
  wire fall_split;
  wire fall_none;
  wire fall_dtcm;
  wire fall_signature;
  wire fallback;
  wire [FALLBACK_W-1:0] fallback_code;
  wire esc_third;
  wire sig_third_match;
  wire sig_pass;
  wire point_reused;
  wire [CW_XLEN-1:0] restore_data;
  wire [CW_XLEN-1:0] sig_rotate;
  wire second_alarm;
  wire outside_wait;
  wire counted;
  wire first_retire;
  wire over_limit;
  wire restore_single;
  wire restore_last;
  wire restore_finished;
  wire window_close;
  wire esc_window;
  wire esc_limit;
  wire esc_uncorr;
  wire esc_mismatch;
  wire escalate;
  wire complete;
  wire rec_read;
  wire rec_data_read;
  wire [CW_REC_WORDS-1:0] rec_words_read;
  wire [CW_REC_WORDS-1:0] rec_corr_new;
  wire gate_rec_uncorr;

  // start and status
  assign triple = (TRIPLE != 0) && cfg_triple && cfg_active;
  assign third_live = triple && third_alarm;
  assign busy = (rb_state_q != ST_IDLE);
  assign start = cfg_active && !safe_state && (alarm || third_live) && !busy;
  assign start_forward = start && triple && !(alarm && third_live);
  assign start_third = start_forward && !alarm;
  assign rb_start = start;
  assign rb_halt = start || (rb_state_q == ST_HALT) || (rb_state_q == ST_RESTORE) ||
      (rb_state_q == ST_SETUP) || (rb_state_q == ST_STOP);
  assign in_sequence = (rb_state_q == ST_HALT) || (rb_state_q == ST_RESTORE) ||
      (rb_state_q == ST_SETUP) || (rb_state_q == ST_RESUME);
  assign stat_rollback = in_sequence && !fwd_q;
  assign stat_forward = in_sequence && fwd_q;

  // masked from the alarm until the resume, and for good after an escalation
  // after a third-core alarm the main/checker compares made up to the alarm cycle still count
  assign cmp_mask = (start && !start_third) || mask_q;
  assign stream_stop = stop_q || start;

  // the vote of the divergent cycle is presented two cycles after the alarm
  assign cmp_third_mask = !triple || (mask_q && !start_q);

  // an alarm right after a masked cycle cannot come from a new compare, and a main/checker alarm
  // in the cycle after a third-core alarm belongs to the forward decision
  assign second_alarm = busy && (rb_state_q != ST_STOP) && alarm && !mask_q &&
      !(start_q && kind_third_q);
  assign esc_third = busy && (rb_state_q != ST_STOP) && third_live && !mask_q && !start_q;

  // recovery time leaves out the cycles in which the resumed core waits for a bus response or in
  // a wfi, except that a wfi during replay retires without waiting and is counted
  assign outside_wait = (rb_state_q == ST_RESUME) &&
      (gate_rsp_wait || (main_stat_wfi && !replay_active));
  assign counted = !outside_wait;
  assign first_retire = (rb_state_q == ST_RESUME) && main_ret_valid;
  assign over_limit = in_sequence && counted && (count_q == COUNT_LIMIT);

  // restore sequence
  assign rst_index = word_q;
  assign restore_last = restore_busy_q && (word_q == LAST_WORD);
  assign restore_finished = !unwind_busy_q && !restore_busy_q && !restore_valid &&
      (delay_q == {DRAIN_W{1'b0}});

  /* verilator lint_off PINCONNECTEMPTY */
  cw_secded_dec #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_restore_dec (
      .dec_code    (rst_code),
      .dec_addr    (restore_index),
      .dec_data    (restore_data),
      .dec_single  (restore_single),
      .dec_double  (),
      .dec_syndrome()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // targets and replay setup
  assign unwind_to = fwd_q ? fwd_target_undo : target_undo;
  assign replay_horizon = horizon_q;
  assign window_close = valid_pulse && (valid_step >= horizon_q);

  // The gate reads the record from the arm until the answer, which can come after the commit,
  // and flags each word in the cycle after its read. A record that the arm leaves unarmed has
  // only its request word read.
  assign rec_read = rec_read_q && (rb_state_q != ST_STOP);
  assign rec_data_read = rec_read && (gate_replay_armed || !rec_armed_q);
  assign rec_words_read = ({CW_REC_WORDS{rec_read}} & REC_REQ_WORD) |
      ({CW_REC_WORDS{rec_data_read}} & ~REC_REQ_WORD);
  assign rec_corr_new = gate_rec_single & rec_words_read & ~rec_corr_seen_q;

  // escalation rules
  assign gate_rec_uncorr = |(gate_rec_double & rec_words_read);
  assign esc_window = second_alarm || esc_third;
  assign esc_limit = over_limit;
  assign esc_uncorr = busy && (rb_state_q != ST_STOP) && (undo_err_uncorr || replay_err_uncorr ||
      restore_uncorr_main || restore_uncorr_check || (triple && restore_uncorr_third) ||
      gate_rec_uncorr);
  assign esc_mismatch = busy && (rb_state_q != ST_STOP) && (replay_mismatch ||
      (gate_replay_mismatch && !gate_rec_uncorr) || (main_ret_valid && gate_replay_armed));
  assign escalate = esc_window || esc_limit || esc_uncorr || esc_mismatch;
  assign complete = first_retire && !escalate;

  // the logs and the record arm stop in the escalation cycle and stay stopped until reset
  assign rb_stop = (rb_state_q == ST_STOP) || escalate || (busy && safe_state);
  assign gate_replay_arm = record_arm_q && !rb_stop;

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_state_q <= ST_IDLE;
      horizon_live_q <= {CW_STEP_W{1'b0}};
      horizon_q <= {CW_STEP_W{1'b0}};
      past_horizon_q <= 1'b0;
      mask_q <= 1'b0;
      stop_q <= 1'b0;
      flushed_q <= 1'b0;
      delay_q <= {DRAIN_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      unwind_busy_q <= 1'b0;
      restore_busy_q <= 1'b0;
      word_q <= CW_ARCH_PC;
      setup_first_q <= 1'b0;
      rec_armed_q <= 1'b0;
      rec_answer_q <= 1'b0;
      rec_read_q <= 1'b0;
      record_arm_q <= 1'b0;
      rb_flush <= 1'b0;
      unwind_start <= 1'b0;
      restore_valid <= 1'b0;
      restore_index <= CW_ARCH_PC;
      restore_done <= 1'b0;
      replay_start <= 1'b0;
      horizon_req <= 1'b0;
    end else begin
      rb_flush <= 1'b0;
      unwind_start <= 1'b0;
      restore_valid <= restore_busy_q;
      restore_index <= word_q;
      restore_done <= 1'b0;
      replay_start <= 1'b0;
      horizon_req <= 1'b0;
      record_arm_q <= 1'b0;

      // horizon, one step after the newest verified event
      if (vfy_valid) begin
        horizon_live_q <= vfy_step + STEP_ONE;
      end

      if (in_sequence && counted) begin
        count_q <= count_q + 1'b1;
      end

      if (restore_busy_q) begin
        word_q <= word_q + 1'b1;
        if (restore_last) begin
          restore_busy_q <= 1'b0;
          delay_q <= triple ? DECODE_CYCLES_TRIPLE : DECODE_CYCLES;
        end
      end
      if (unwind_done) begin
        unwind_busy_q <= 1'b0;
      end

      // the gate shows its arm decision in the cycle after the arm, and an armed record answers
      // the first event after the resume
      rec_armed_q  <= gate_replay_arm;
      rec_answer_q <= !main_ret_valid && (rec_answer_q || gate_replay_armed);
      rec_read_q   <= gate_replay_arm || gate_replay_armed || (rec_answer_q && gate_rsp_wait);

      case (rb_state_q)
        ST_IDLE: begin
          if (start) begin
            rb_state_q <= ST_HALT;
            horizon_q <= horizon_live_q;
            mask_q <= !start_third;
            stop_q <= 1'b1;
            flushed_q <= 1'b0;
            delay_q <= HALTED_ONE;
            count_q <= {COUNT_W{1'b0}};
          end
        end
        ST_HALT: begin
          if (!flushed_q) begin
            if (delay_q != FLUSH_LIMIT) begin
              delay_q <= delay_q + 1'b1;
            end
            if (main_stat_idle || (core_parked && (delay_q >= PARK_CYCLES)) ||
                (delay_q == FLUSH_LIMIT)) begin
              rb_flush  <= 1'b1;
              flushed_q <= 1'b1;
              delay_q   <= DRAIN_CYCLES;
            end
          end else if (delay_q != {DRAIN_W{1'b0}}) begin
            delay_q <= delay_q - 1'b1;
          end else begin
            rb_state_q <= ST_RESTORE;
            unwind_start <= 1'b1;
            unwind_busy_q <= 1'b1;
            restore_busy_q <= 1'b1;
            word_q <= CW_ARCH_PC;
            past_horizon_q <= (target_step >= horizon_q);
          end
        end
        ST_RESTORE: begin
          if (!restore_busy_q && (delay_q != {DRAIN_W{1'b0}})) begin
            delay_q <= delay_q - 1'b1;
          end
          if (restore_finished && fall_signature) begin
            // the rollback unwinds on from the recovery point and restores the target instead
            unwind_start <= 1'b1;
            unwind_busy_q <= 1'b1;
            restore_busy_q <= 1'b1;
            word_q <= CW_ARCH_PC;
            past_horizon_q <= (target_step >= horizon_q);
          end else if (restore_finished) begin
            rb_state_q <= ST_SETUP;
            setup_first_q <= 1'b1;
            delay_q <= SETTLE_CYCLES;
            restore_done <= 1'b1;
            stop_q <= 1'b0;
            if (fwd_q) begin
              horizon_q <= fwd_step;
              past_horizon_q <= 1'b1;
            end
          end
        end
        ST_SETUP: begin
          // rewind the replay log and arm the record, then give both a few cycles to settle
          setup_first_q <= 1'b0;
          if (setup_first_q) begin
            replay_start <= 1'b1;
            record_arm_q <= 1'b1;
          end else if (delay_q != {DRAIN_W{1'b0}}) begin
            delay_q <= delay_q - 1'b1;
          end else begin
            rb_state_q <= ST_RESUME;
            mask_q <= 1'b0;
            horizon_req <= past_horizon_q;
          end
        end
        ST_RESUME: begin
          if (complete) begin
            rb_state_q <= ST_WINDOW;
          end
        end
        ST_WINDOW: begin
          if (window_close) begin
            rb_state_q <= ST_IDLE;
          end
        end
        default: begin
        end
      endcase

      if (replay_end && ((rb_state_q == ST_RESUME) || (rb_state_q == ST_WINDOW))) begin
        horizon_req <= 1'b1;
      end

      if (start_q && kind_third_q) begin
        mask_q <= 1'b1;
      end

      // an escalation or the safe state ends the sequence and keeps the comparators quiet
      if (alarm && busy) begin
        stop_q <= 1'b1;
      end
      if ((escalate || safe_state) && busy) begin
        rb_state_q <= ST_STOP;
        mask_q <= 1'b1;
        stop_q <= 1'b1;
        restore_busy_q <= 1'b0;
        unwind_busy_q <= 1'b0;
        unwind_start <= 1'b0;
        restore_valid <= 1'b0;
        restore_done <= 1'b0;
        replay_start <= 1'b0;
        record_arm_q <= 1'b0;
        horizon_req <= 1'b0;
      end
    end
  end

  // reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_recovery_valid <= 1'b0;
      stat_recovery_cycles <= {REG_DATA_W{1'b0}};
      rec_corr_seen_q <= {CW_REC_WORDS{1'b0}};
      flt_log_corr <= 1'b0;
      flt_log_uncorr <= 1'b0;
      flt_recovered <= 1'b0;
      flt_escalated <= 1'b0;
      flt_rb_window <= 1'b0;
      flt_rb_limit <= 1'b0;
      flt_rb_mismatch <= 1'b0;
    end else begin
      stat_recovery_valid <= complete;
      flt_recovered <= complete && !fwd_q;
      if (complete) begin
        stat_recovery_cycles <= {{(REG_DATA_W - COUNT_W) {1'b0}}, count_q + 1'b1};
      end

      // a record word's corrected flag stays up while it is read, so each word is reported once
      rec_corr_seen_q <= gate_rec_single & rec_words_read;
      flt_log_corr <= undo_err_corr || replay_err_corr || (restore_valid && restore_single) ||
          (|rec_corr_new);
      flt_escalated <= escalate;
      flt_rb_window <= esc_window;
      flt_rb_limit <= esc_limit;
      flt_rb_mismatch <= esc_mismatch;
      flt_log_uncorr <= esc_uncorr;
    end
  end

  // forward decision
  assign decide = fwd_q && (age_q == AGE_DECIDE) && !kind_third_q;
  assign vote_main_only = vote_main && !vote_check && !vote_split;
  assign vote_check_only = vote_check && !vote_main && !vote_split;
  assign fall_both = start && triple && alarm && third_alarm;
  assign fall_pair = fwd_q && kind_third_q && alarm &&
      ((age_q == AGE_MASK) || (age_q == AGE_DECIDE));
  assign fall_split = decide && vote_split;
  assign fall_none = decide && !vote_split && !vote_main_only && !vote_check_only;
  assign fall_dtcm = decide && vote_check_only && fwd_suspect;
  assign fall_signature = fwd_q && (rb_state_q == ST_RESTORE) && restore_finished && !sig_pass;
  assign fallback = !escalate &&
      (fall_both || fall_pair || fall_split || fall_none || fall_dtcm || fall_signature);

  assign fallback_code = fall_both ? FALLBACK_BOTH :
      (fall_split ? FALLBACK_SPLIT : (fall_dtcm ? FALLBACK_DTCM :
      (fall_signature ? FALLBACK_SIGNATURE : FALLBACK_NO_MAJORITY)));

  // donor freeze, tap and the verified stream kept after a third-core alarm
  assign rb_freeze_third = (start_forward && !start_third) || (freeze_q && !kind_third_q);
  assign rb_freeze_check = start_third || (freeze_q && kind_third_q);
  // the donor is named from T+1, so no path from the alarm runs through the tap select
  assign rb_donor_sel = kind_third_q;
  assign rb_tap_donor = fwd_q && (age_q == AGE_TAP) && (rb_state_q != ST_STOP);
  assign stream_extend = start_third || extend_q;
  assign fwd_mark = start && triple;
  assign fwd_third = !alarm;
  assign fwd_validate = fwd_q && restore_done;
  assign fwd_drop = fall_signature && !escalate;

  // signature check against the fold of the words read for the restore
  assign sig_rotate = (sig_word_q << sig_index_q) |
      (sig_word_q >> (ROTATE_SPAN - {1'b0, sig_index_q}));
  assign sig_third_match = (third_sig_value == sig_fold_q);
  assign sig_pass = sig_main_ok_q && sig_check_ok_q && sig_point_ok_q &&
      (sig_pending_q ? sig_third_match : sig_third_ok_q);

  // a reused checkpoint is restored with its own mcycle, and nothing was copied
  assign point_reused = (fwd_step == target_step);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      fwd_q <= 1'b0;
      kind_third_q <= 1'b0;
      age_q <= {AGE_W{1'b0}};
      freeze_q <= 1'b0;
      extend_q <= 1'b0;
      minority_q <= MINORITY_MAIN;
      sig_pending_q <= 1'b0;
      sig_main_ok_q <= 1'b0;
      sig_check_ok_q <= 1'b0;
      sig_third_ok_q <= 1'b0;
      sig_point_ok_q <= 1'b0;
      sig_point_q <= {CW_XLEN{1'b0}};
      sig_point_check_q <= {CW_XLEN{1'b0}};
      sig_word_valid_q <= 1'b0;
      sig_index_q <= CW_ARCH_PC;
      sig_word_q <= {CW_XLEN{1'b0}};
      sig_fold_q <= {CW_XLEN{1'b0}};
    end else begin
      start_q <= start;

      if (start) begin
        age_q <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else if (busy && (age_q != AGE_RELEASE)) begin
        age_q <= age_q + 1'b1;
      end

      if (start) begin
        kind_third_q <= start_third;
      end

      if (start_forward) begin
        freeze_q <= 1'b1;
      end else if (age_q == AGE_TAP) begin
        freeze_q <= 1'b0;
      end

      if (start_third) begin
        extend_q <= 1'b1;
      end else if (alarm || (age_q == AGE_DECIDE)) begin
        extend_q <= 1'b0;
      end

      // minority of the forward recovery in progress
      if (start_third) begin
        minority_q <= MINORITY_THIRD;
      end else if (decide) begin
        minority_q <= vote_check_only ? MINORITY_MAIN : MINORITY_CHECK;
      end

      if (start_forward) begin
        fwd_q <= 1'b1;
      end else if (fallback || complete || escalate || safe_state || (rb_state_q == ST_STOP)) begin
        fwd_q <= 1'b0;
      end

      // The signature of the agreeing core one program cycle after the recovery cycle folds the
      // state that the donor holds, so a fault in the copy from the donor shows against it. After
      // a main/checker alarm the vote decides which of the two copies is the partner.
      if (start_q) begin
        sig_point_q <= kind_third_q ? main_sig_d2 : main_sig_d4;
        sig_point_check_q <= check_sig_d2;
      end else if (decide && vote_check_only) begin
        sig_point_q <= sig_point_check_q;
      end

      // restored words folded as the cores fold their state
      sig_word_valid_q <= restore_valid;
      sig_index_q <= restore_index;
      sig_word_q <= restore_data;
      if (rb_state_q == ST_HALT) begin
        sig_fold_q <= {CW_XLEN{1'b0}};
      end else if (sig_word_valid_q) begin
        sig_fold_q <= sig_fold_q ^ sig_rotate;
      end

      // each core's signature in the second cycle after its last restore word
      if (restore_last) begin
        sig_pending_q <= fwd_q;
      end else if (sig_pending_q && !restore_busy_q && (rb_state_q == ST_RESTORE)) begin
        if (delay_q == SIG_MAIN_DELAY) begin
          sig_main_ok_q  <= (main_sig_value == sig_fold_q);
          sig_point_ok_q <= point_reused || (sig_point_q == sig_fold_q);
        end
        if (delay_q == SIG_CHECK_DELAY) begin
          sig_check_ok_q <= (check_sig_value == sig_fold_q);
        end
        if (delay_q == {DRAIN_W{1'b0}}) begin
          sig_third_ok_q <= sig_third_match;
          sig_pending_q  <= 1'b0;
        end
      end
      if (!fwd_q || (rb_state_q == ST_STOP)) begin
        sig_pending_q <= 1'b0;
      end
    end
  end

  // forward reports
  assign flt_alarm_third = third_live && (start || esc_third);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_forward_minority <= MINORITY_MAIN;
      stat_forward_fallback <= {FALLBACK_W{1'b0}};
      stat_forward_event <= 1'b0;
      stat_fallback_event <= 1'b0;
      flt_forward <= 1'b0;
    end else begin
      stat_forward_event <= complete && fwd_q;
      flt_forward <= complete && fwd_q;
      if (complete && fwd_q) begin
        stat_forward_minority <= minority_q;
      end
      stat_fallback_event <= fallback;
      if (fallback) begin
        stat_forward_fallback <= fallback_code;
      end
    end
  end

  // interrupted rollback, held across a functional reset
  always @(posedge clk or negedge por_rst_n) begin
    if (!por_rst_n) begin
      open_q <= 1'b0;
    end else if (func_quiesce) begin
      open_q <= 1'b0;
    end else if (start) begin
      open_q <= 1'b1;
    end else if (complete) begin
      open_q <= 1'b0;
    end
  end

  // a rollback that starts in the quiesce cycle is cut off by the reset, one that completes in it is not
  assign flt_rb_interrupted = func_quiesce && (open_q || start) && !complete;

endmodule
