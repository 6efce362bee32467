module cw_recovery_formal (
    clk,
    rst_n,
    por_rst_n,
    func_quiesce,
    cfg_ckpt_interval_low,
    cfg_boot_addr,
    safe_state,
    cmp_alarm,
    main_ret_valid,
    main_ret_step_low,
    main_ret_input_read,
    main_ret_trap_kind,
    main_ret_trap_cause,
    main_stat_idle,
    main_stat_wfi,
    main_ckpt_hold,
    main_ckpt_tap_valid,
    main_ckpt_tap_words,
    main_ckpt_tap_step,
    cmp_ret_insn,
    cmp_ret_rd,
    cmp_ret_rd_we,
    cmp_ret_rd_data,
    restore_uncorr_main,
    restore_uncorr_check,
    gate_ckpt_req,
    gate_ckpt_wait,
    core_parked,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rsp_wait,
    gate_rec_valid,
    gate_rec_tag,
    gate_rec_single,
    gate_rec_double,
    store_accept,
    undo_addr_low,
    undo_data_low,
    unwind_ready,
    sym_pos,
    sym_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter PROOF = 0;
  parameter LIMIT = CW_RB_LIMIT;
  parameter LOG_ERRORS = 0;

  localparam PROOF_SEQUENCE = 0;
  localparam PROOF_ESCALATE = 1;
  localparam PROOF_UNWIND = 2;
  localparam PROOF_RESTORE = 3;
  localparam PROOF_COVER = 4;
  localparam PROOF_TARGET = 5;
  localparam PROOF_REPLAY = 6;
  localparam PROOF_PROGRESS = 7;
  localparam PROOF_UNDO = 8;
  localparam PROOF_COVER_DEEP = 9;
  localparam PROOF_REPLAY_LOG = 10;
  localparam PROOF_REPLAY_KEPT = 11;

  // tasks that carry the induction lemmas
  localparam LOG_LEMMAS = (PROOF == PROOF_REPLAY_LOG) || (PROOF == PROOF_REPLAY_KEPT);
  localparam REPLAY_LEMMAS = (PROOF == PROOF_REPLAY) || LOG_LEMMAS;
  localparam LEMMAS = REPLAY_LEMMAS || (PROOF == PROOF_RESTORE) || (PROOF == PROOF_UNDO) ||
      (PROOF == PROOF_UNWIND) || (PROOF == PROOF_PROGRESS) || (PROOF == PROOF_ESCALATE) ||
      (PROOF == PROOF_SEQUENCE) || (PROOF == PROOF_TARGET);

  // reduced sizes
  parameter UNDO_DEPTH = 8;
  parameter UNDO_HIGH = 6;
  parameter UNDO_POS_W = 4;
  localparam REPLAY_DEPTH = 4;
  localparam REPLAY_HIGH = 2;
  localparam REPLAY_POS_W = 3;
  localparam INTERVAL_MAX = 4;
  localparam STEP_BITS = 5;
  localparam INTERVAL_W = 3;
  localparam COUNT_W = CW_RB_COUNT_W;
  localparam RESTORE_WORDS = 4;
  localparam UNDO_ADDR_BITS = 4;
  localparam UNDO_DATA_BITS = 8;
  localparam RESTORE_DATA_W = 8;

  localparam REG_DATA_W = 32;
  localparam TAP_STEP_WORD = CW_ARCH_STEP - CW_ARCH_MODE + 1;
  localparam [CW_STEP_W-1:0] STEP_ONE = 1;
  localparam [CW_STEP_W-1:0] STEP_TOP = (1 << STEP_BITS) - 1;
  localparam [UNDO_POS_W-1:0] UNDO_ONE = 1;
  localparam [REPLAY_POS_W-1:0] REPLAY_ONE = 1;
  localparam [CW_ARCH_IDX_W-1:0] LAST_WORD = RESTORE_WORDS - 1;
  localparam [CW_ARCH_IDX_W:0] WORDS = RESTORE_WORDS;
  localparam [CW_XLEN-1:0] KEPT_MASK = {CW_XLEN{1'b1}} >> (CW_XLEN - RESTORE_DATA_W);
  localparam [COUNT_W-1:0] COUNT_LIMIT = LIMIT;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_VALIDATE = 2'd3;
  localparam ENTRY_W = CW_TCM_WORD_ADDR_W + CW_TCM_DATA_W;
  localparam REPLAY_ENTRY_W = CW_STEP_W + CW_XLEN + CW_RLOG_KIND_W + CW_CAUSE_W + 3 * CW_TCM_CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;
  input wire func_quiesce;
  input wire [INTERVAL_W-1:0] cfg_ckpt_interval_low;
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire safe_state;
  input wire cmp_alarm;
  input wire main_ret_valid;
  input wire [STEP_BITS-1:0] main_ret_step_low;
  input wire main_ret_input_read;
  input wire [CW_TRAP_KIND_W-1:0] main_ret_trap_kind;
  input wire [CW_CAUSE_W-1:0] main_ret_trap_cause;
  input wire main_stat_idle;
  input wire main_stat_wfi;
  input wire main_ckpt_hold;
  input wire main_ckpt_tap_valid;
  input wire [CW_TAP_W-1:0] main_ckpt_tap_words;
  input wire [STEP_BITS-1:0] main_ckpt_tap_step;
  input wire [CW_INSN_W-1:0] cmp_ret_insn;
  input wire [CW_REG_IDX_W-1:0] cmp_ret_rd;
  input wire cmp_ret_rd_we;
  input wire [CW_XLEN-1:0] cmp_ret_rd_data;
  input wire restore_uncorr_main;
  input wire restore_uncorr_check;
  input wire gate_ckpt_req;
  input wire gate_ckpt_wait;
  input wire core_parked;
  input wire gate_replay_armed;
  input wire gate_replay_mismatch;
  input wire gate_rsp_wait;
  input wire gate_rec_valid;
  input wire [CW_CKPT_TAG_W-1:0] gate_rec_tag;
  input wire [CW_REC_WORDS-1:0] gate_rec_single;
  input wire [CW_REC_WORDS-1:0] gate_rec_double;
  input wire store_accept;
  input wire [UNDO_ADDR_BITS-1:0] undo_addr_low;
  input wire [UNDO_DATA_BITS-1:0] undo_data_low;
  input wire unwind_ready;
  input wire [UNDO_POS_W-1:0] sym_pos;
  input wire [CW_ARCH_IDX_W-1:0] sym_word;

  // step counts, the interval and the undo entries are narrow, zero-extended to their port widths
  wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr = {
    {(CW_TCM_WORD_ADDR_W - UNDO_ADDR_BITS) {1'b0}}, undo_addr_low
  };
  wire [CW_TCM_DATA_W-1:0] undo_data = {{(CW_TCM_DATA_W - UNDO_DATA_BITS) {1'b0}}, undo_data_low};
  wire [CW_STEP_W-1:0] main_ret_step = {{(CW_STEP_W - STEP_BITS) {1'b0}}, main_ret_step_low};
  wire [REG_DATA_W-1:0] cfg_ckpt_interval = {
    {(REG_DATA_W - INTERVAL_W) {1'b0}}, cfg_ckpt_interval_low
  };
  wire [CW_TAP_W-1:0] main_ckpt_tap_data = {
    main_ckpt_tap_words[CW_TAP_W-1:(TAP_STEP_WORD+1)*CW_XLEN],
    {(CW_XLEN - STEP_BITS) {1'b0}},
    main_ckpt_tap_step,
    main_ckpt_tap_words[TAP_STEP_WORD*CW_XLEN-1:0]
  };

  wire cmp_mask;
  wire rb_halt;
  wire rb_flush;
  wire rb_ckpt_req;
  wire rb_input_hold;
  wire rb_irq_holdoff;
  wire rb_replay_active;
  wire rb_replay_event_valid;
  wire [CW_STEP_W-1:0] rb_replay_event_step;
  wire [CW_REPLAY_KIND_W-1:0] rb_replay_event_kind;
  wire [CW_CAUSE_W-1:0] rb_replay_event_cause;
  wire rb_replay_read_valid;
  wire [CW_XLEN-1:0] rb_replay_read_value;
  wire rb_restore_valid;
  wire [CW_ARCH_IDX_W-1:0] rb_restore_index;
  wire [CW_RESTORE_CODE_W-1:0] rb_restore_code;
  wire gate_ckpt_done;
  wire [CW_CKPT_TAG_W-1:0] gate_ckpt_tag;
  wire gate_rec_retire;
  wire gate_replay_arm;
  wire [CW_CKPT_TAG_W-1:0] gate_replay_tag;
  wire undo_ready;
  wire unwind_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  wire [CW_TCM_DATA_W-1:0] unwind_data;
  wire stat_rollback;
  wire stat_replay;
  wire stat_ckpt_valid;
  wire stat_ckpt_hold;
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

  // the old-data tap of a store lands two cycles after the tcm accepted it
  reg [1:0] store_q;
  wire undo_valid = store_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_q <= 2'b00;
    end else begin
      store_q <= {store_q[0], store_accept};
    end
  end

  // the comparator's retire port is the main core's, two cycles later
  reg cmp_ret_valid;
  reg [CW_STEP_W-1:0] cmp_ret_step;
  reg cmp_ret_input_read;
  reg [CW_TRAP_KIND_W-1:0] cmp_ret_trap_kind;
  reg [CW_CAUSE_W-1:0] cmp_ret_trap_cause;
  reg skew_valid_q;
  reg [CW_STEP_W-1:0] skew_step_q;
  reg skew_input_read_q;
  reg [CW_TRAP_KIND_W-1:0] skew_trap_kind_q;
  reg [CW_CAUSE_W-1:0] skew_trap_cause_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_valid_q <= 1'b0;
      skew_step_q <= {CW_STEP_W{1'b0}};
      skew_input_read_q <= 1'b0;
      skew_trap_kind_q <= CW_TRAP_NONE;
      skew_trap_cause_q <= {CW_CAUSE_W{1'b0}};
      cmp_ret_valid <= 1'b0;
      cmp_ret_step <= {CW_STEP_W{1'b0}};
      cmp_ret_input_read <= 1'b0;
      cmp_ret_trap_kind <= CW_TRAP_NONE;
      cmp_ret_trap_cause <= {CW_CAUSE_W{1'b0}};
    end else begin
      skew_valid_q <= main_ret_valid;
      skew_step_q <= main_ret_step;
      skew_input_read_q <= main_ret_input_read;
      skew_trap_kind_q <= main_ret_trap_kind;
      skew_trap_cause_q <= main_ret_trap_cause;
      cmp_ret_valid <= skew_valid_q;
      cmp_ret_step <= skew_step_q;
      cmp_ret_input_read <= skew_input_read_q;
      cmp_ret_trap_kind <= skew_trap_kind_q;
      cmp_ret_trap_cause <= skew_trap_cause_q;
    end
  end

  cw_recovery #(
      .UNDO_DEPTH    (UNDO_DEPTH),
      .UNDO_HIGH     (UNDO_HIGH),
      .UNDO_POS_W    (UNDO_POS_W),
      .REPLAY_DEPTH  (REPLAY_DEPTH),
      .REPLAY_HIGH   (REPLAY_HIGH),
      .REPLAY_POS_W  (REPLAY_POS_W),
      .RB_LIMIT      (LIMIT),
      .RB_COUNT_W    (COUNT_W),
      .RESTORE_WORDS (RESTORE_WORDS),
      .RESTORE_DATA_W(RESTORE_DATA_W),
      .TRIPLE        (0)
  ) u_rec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .por_rst_n            (por_rst_n),
      .func_quiesce         (func_quiesce),
      .cfg_split            (1'b0),
      .cfg_ckpt_interval    (cfg_ckpt_interval),
      .cfg_boot_addr        (cfg_boot_addr),
      .safe_state           (safe_state),
      .cmp_alarm            (cmp_alarm),
      .cmp_mask             (cmp_mask),
      .main_ret_valid       (main_ret_valid),
      .main_ret_step        (main_ret_step),
      .main_ret_input_read  (main_ret_input_read),
      .main_ret_trap_kind   (main_ret_trap_kind),
      .main_ret_trap_cause  (main_ret_trap_cause),
      .main_stat_idle       (main_stat_idle),
      .main_stat_wfi        (main_stat_wfi),
      .main_ckpt_hold       (main_ckpt_hold),
      .main_ckpt_tap_valid  (main_ckpt_tap_valid),
      .main_ckpt_tap_data   (main_ckpt_tap_data),
      .cmp_ret_valid        (cmp_ret_valid),
      .cmp_ret_insn         (cmp_ret_insn),
      .cmp_ret_step         (cmp_ret_step),
      .cmp_ret_rd           (cmp_ret_rd),
      .cmp_ret_rd_we        (cmp_ret_rd_we),
      .cmp_ret_rd_data      (cmp_ret_rd_data),
      .cmp_ret_input_read   (cmp_ret_input_read),
      .cmp_ret_trap_kind    (cmp_ret_trap_kind),
      .cmp_ret_trap_cause   (cmp_ret_trap_cause),
      .rb_halt              (rb_halt),
      .rb_flush             (rb_flush),
      .rb_ckpt_req          (rb_ckpt_req),
      .rb_input_hold        (rb_input_hold),
      .rb_irq_holdoff       (rb_irq_holdoff),
      .rb_replay_active     (rb_replay_active),
      .rb_replay_event_valid(rb_replay_event_valid),
      .rb_replay_event_step (rb_replay_event_step),
      .rb_replay_event_kind (rb_replay_event_kind),
      .rb_replay_event_cause(rb_replay_event_cause),
      .rb_replay_read_valid (rb_replay_read_valid),
      .rb_replay_read_value (rb_replay_read_value),
      .rb_restore_valid     (rb_restore_valid),
      .rb_restore_index     (rb_restore_index),
      .rb_restore_code      (rb_restore_code),
      .restore_uncorr_main  (restore_uncorr_main),
      .restore_uncorr_check (restore_uncorr_check),
      .gate_ckpt_req        (gate_ckpt_req),
      .gate_ckpt_done       (gate_ckpt_done),
      .gate_ckpt_tag        (gate_ckpt_tag),
      .gate_ckpt_wait       (gate_ckpt_wait),
      .core_parked          (core_parked),
      .gate_rec_retire      (gate_rec_retire),
      .gate_replay_arm      (gate_replay_arm),
      .gate_replay_tag      (gate_replay_tag),
      .gate_replay_armed    (gate_replay_armed),
      .gate_replay_mismatch (gate_replay_mismatch),
      .gate_rsp_wait        (gate_rsp_wait),
      .gate_rec_valid       (gate_rec_valid),
      .gate_rec_tag         (gate_rec_tag),
      .gate_rec_single      (gate_rec_single),
      .gate_rec_double      (gate_rec_double),
      .undo_valid           (undo_valid),
      .undo_addr            (undo_addr),
      .undo_data            (undo_data),
      .undo_ready           (undo_ready),
      .unwind_valid         (unwind_valid),
      .unwind_addr          (unwind_addr),
      .unwind_data          (unwind_data),
      .unwind_ready         (unwind_ready),
      .stat_rollback        (stat_rollback),
      .stat_replay          (stat_replay),
      .stat_ckpt_valid      (stat_ckpt_valid),
      .stat_ckpt_hold       (stat_ckpt_hold),
      .stat_recovery_valid  (stat_recovery_valid),
      .stat_recovery_cycles (stat_recovery_cycles),
      .flt_log_corr         (flt_log_corr),
      .flt_log_uncorr       (flt_log_uncorr),
      .flt_recovered        (flt_recovered),
      .flt_escalated        (flt_escalated),
      .flt_rb_window        (flt_rb_window),
      .flt_rb_limit         (flt_rb_limit),
      .flt_rb_mismatch      (flt_rb_mismatch),
      .flt_rb_interrupted   (flt_rb_interrupted)
  );

  // controller states, as cw_rb_ctl numbers them
  localparam RB_STATE_W = 3;
  localparam [RB_STATE_W-1:0] RB_IDLE = 3'd0;
  localparam [RB_STATE_W-1:0] RB_HALT = 3'd1;
  localparam [RB_STATE_W-1:0] RB_RESTORE = 3'd2;
  localparam [RB_STATE_W-1:0] RB_SETUP = 3'd3;
  localparam [RB_STATE_W-1:0] RB_RESUME = 3'd4;
  localparam [RB_STATE_W-1:0] RB_WINDOW = 3'd5;
  localparam [RB_STATE_W-1:0] RB_STOP = 3'd6;

  // internal points the properties name
  wire [RB_STATE_W-1:0] rb_state = u_rec.u_rb_ctl.rb_state_q;
  wire rb_halt_state = (rb_state == RB_HALT) || (rb_state == RB_RESTORE) ||
      (rb_state == RB_SETUP) || (rb_state == RB_STOP);
  wire valid_pulse = u_rec.valid_pulse;
  wire [CW_STEP_W-1:0] valid_step = u_rec.valid_step;
  wire [CW_STEP_W-1:0] target_step = u_rec.target_step;
  wire [UNDO_POS_W-1:0] target_undo = u_rec.target_undo;
  wire [REPLAY_POS_W-1:0] target_replay = u_rec.target_replay;
  wire rb_start = u_rec.rb_start;
  wire restore_done = u_rec.restore_done;
  wire unwind_start = u_rec.unwind_start;
  wire rb_stop = u_rec.rb_stop;
  wire unwind_begin = unwind_start && !rb_stop;
  wire unwind_done = u_rec.unwind_done;
  wire [UNDO_POS_W-1:0] unwind_to = u_rec.unwind_to;
  wire replay_start = u_rec.replay_start;
  wire replay_begin = replay_start && !rb_stop;
  wire replay_end = u_rec.replay_end;
  wire [CW_STEP_W-1:0] replay_horizon = u_rec.replay_horizon;
  wire undo_err_uncorr = u_rec.undo_err_uncorr;
  wire replay_err_uncorr = u_rec.replay_err_uncorr;
  wire replay_mismatch = u_rec.replay_mismatch;
  wire newest = u_rec.u_ckpt.newest_q;
  wire tap_write = u_rec.u_ckpt.tap_write;
  wire tap_buffer = u_rec.u_ckpt.tap_buffer;
  wire undo_write = u_rec.u_undo.app_write;
  wire [UNDO_POS_W-1:0] undo_head_q = u_rec.u_undo.head_q;
  wire undo_busy = u_rec.u_undo.busy_q;
  wire replay_lost = u_rec.u_replay.lost;
  wire undo_dec_error = u_rec.u_undo.dec_uncorr || u_rec.u_undo.dec_corr;
  wire replay_dec_error = u_rec.u_replay.dec_uncorr || u_rec.u_replay.dec_corr;
  wire [REPLAY_POS_W-1:0] replay_remain = u_rec.u_replay.remain_q;
  wire replay_full = u_rec.u_replay.full;
  wire [ENTRY_W+CW_TCM_CHECK_W*2-1:0] undo_flip = u_rec.u_undo.u_ram.ram_flip;
  wire [REPLAY_ENTRY_W-1:0] replay_flip = u_rec.u_replay.u_ram.ram_flip;

  // formal start
  reg init_q = 1'b1;
  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // event classes of the retire port
  wire [CW_STEP_W-1:0] tap_step = main_ckpt_tap_data[TAP_STEP_WORD*CW_XLEN+:CW_XLEN];
  wire ret_event = main_ret_valid &&
      ((main_ret_input_read && (main_ret_trap_kind == CW_TRAP_NONE)) ||
       (main_ret_trap_kind == CW_TRAP_INTERRUPT) ||
       ((main_ret_trap_kind == CW_TRAP_DEBUG) && (main_ret_trap_cause == CW_DEBUG_CAUSE_HALTREQ)));

  // rollback phases seen from the ports
  reg seq_q;
  reg flushed_q;
  reg unwind_started_q;
  reg unwind_ended_q;
  reg restore_ended_q;
  reg replay_started_q;
  reg [CW_ARCH_IDX_W:0] words_q;
  reg window_q;
  reg retired_q;
  reg stopped_q;
  reg safe_stop_q;
  reg mask_q;
  reg hold_q;
  reg [COUNT_W-1:0] halt_count_q;
  reg at_horizon_q;
  reg [1:0] flat_q;
  reg restore_valid_q;
  reg restore_valid_d2_q;
  reg req_out_q;
  reg [CW_STEP_W-1:0] next_step_q;

  wire resume = seq_q && !rb_halt;
  wire busy = seq_q || window_q;
  wire alarm_free = cmp_alarm && !rb_start && !stopped_q && !safe_stop_q && !flt_escalated;

  // verified stream and horizon, rebuilt from the retire port
  reg [3:0] vfy_valid_q;
  reg [CW_STEP_W-1:0] vfy_step_d1_q;
  reg [CW_STEP_W-1:0] vfy_step_d2_q;
  reg [CW_STEP_W-1:0] vfy_step_d3_q;
  reg [CW_STEP_W-1:0] vfy_step_q;
  reg [3:0] vfy_event_q;
  reg stream_stop_q;
  reg [CW_STEP_W-1:0] horizon_live_q;
  reg [CW_STEP_W-1:0] horizon_q;
  reg [REPLAY_POS_W-1:0] events_q;
  reg [REPLAY_POS_W-1:0] events_at_alarm_q;
  // the horizon and the event count follow the design's own verified stream, which
  // a_stream_stops keeps inside the stream rebuilt here
  wire vfy_expect = vfy_valid_q[3] && !cmp_alarm && !stream_stop_q;
  wire vfy = u_rec.vfy_valid;
  wire vfy_event = vfy && vfy_event_q[3];

  // checkpoint model
  reg pend_q;
  reg [AGE_W-1:0] pend_age_q;
  reg [CW_STEP_W-1:0] pend_step_q;
  reg [UNDO_POS_W-1:0] pend_undo_q;
  reg [CW_STEP_W-1:0] tgt_step_q;
  reg [UNDO_POS_W-1:0] tgt_undo_q;
  reg tgt_buffer_q;
  reg [UNDO_POS_W-1:0] head_q;
  wire [UNDO_POS_W-1:0] head = head_q + {{(UNDO_POS_W - 1) {1'b0}}, undo_valid};
  wire tap_taken = main_ckpt_tap_valid && req_out_q && !rb_start;
  wire tap_new = tap_taken && (tap_step != tgt_step_q) && !cmp_alarm;
  wire validate = pend_q && (pend_age_q == AGE_VALIDATE) && !cmp_alarm && !rb_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= 1'b0;
      flushed_q <= 1'b0;
      unwind_started_q <= 1'b0;
      unwind_ended_q <= 1'b0;
      restore_ended_q <= 1'b0;
      replay_started_q <= 1'b0;
      words_q <= {(CW_ARCH_IDX_W + 1) {1'b0}};
      window_q <= 1'b0;
      retired_q <= 1'b0;
      stopped_q <= 1'b0;
      safe_stop_q <= 1'b0;
      mask_q <= 1'b0;
      hold_q <= 1'b0;
      at_horizon_q <= 1'b0;
      flat_q <= 2'b00;
      halt_count_q <= {COUNT_W{1'b0}};
      restore_valid_q <= 1'b0;
      restore_valid_d2_q <= 1'b0;
      req_out_q <= 1'b0;
      next_step_q <= {CW_STEP_W{1'b0}};
    end else begin
      mask_q <= cmp_mask;
      hold_q <= rb_input_hold;
      at_horizon_q <= rb_replay_active && main_ret_valid && (main_ret_step + STEP_ONE == horizon_q);
      flat_q <= {flat_q[0], replay_begin && (target_step >= horizon_q)};
      restore_valid_q <= rb_restore_valid;
      restore_valid_d2_q <= restore_valid_q;

      if (rb_start) begin
        seq_q <= 1'b1;
        flushed_q <= 1'b0;
        unwind_started_q <= 1'b0;
        unwind_ended_q <= 1'b0;
        restore_ended_q <= 1'b0;
        replay_started_q <= 1'b0;
        words_q <= {(CW_ARCH_IDX_W + 1) {1'b0}};
        halt_count_q <= {COUNT_W{1'b0}};
      end else if (resume) begin
        seq_q <= 1'b0;
        window_q <= 1'b1;
        retired_q <= 1'b0;
      end else begin
        if (seq_q && (halt_count_q != {COUNT_W{1'b1}})) begin
          halt_count_q <= halt_count_q + 1'b1;
        end
        if (rb_flush) begin
          flushed_q <= 1'b1;
        end
        if (unwind_start) begin
          unwind_started_q <= 1'b1;
        end
        if (unwind_done) begin
          unwind_ended_q <= 1'b1;
        end
        if (restore_done) begin
          restore_ended_q <= 1'b1;
        end
        if (replay_start) begin
          replay_started_q <= 1'b1;
        end
        if (rb_restore_valid) begin
          words_q <= words_q + 1'b1;
        end
      end

      if (window_q && main_ret_valid) begin
        retired_q <= 1'b1;
      end
      if (window_q && retired_q && valid_pulse && (valid_step >= horizon_q)) begin
        window_q <= 1'b0;
      end
      if (flt_escalated) begin
        stopped_q <= 1'b1;
      end
      if (safe_state && (busy || rb_start)) begin
        safe_stop_q <= 1'b1;
      end

      // the core's request is outstanding until its tap or the alarm
      if (main_ckpt_tap_valid || rb_start) begin
        req_out_q <= 1'b0;
      end else if (rb_ckpt_req) begin
        req_out_q <= 1'b1;
      end

      if (resume) begin
        next_step_q <= target_step;
      end else if (main_ret_valid) begin
        next_step_q <= main_ret_step + STEP_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfy_valid_q <= 4'd0;
      vfy_event_q <= 4'd0;
      vfy_step_d1_q <= {CW_STEP_W{1'b0}};
      vfy_step_d2_q <= {CW_STEP_W{1'b0}};
      vfy_step_d3_q <= {CW_STEP_W{1'b0}};
      vfy_step_q <= {CW_STEP_W{1'b0}};
      stream_stop_q <= 1'b0;
      horizon_live_q <= {CW_STEP_W{1'b0}};
      horizon_q <= {CW_STEP_W{1'b0}};
      events_q <= {REPLAY_POS_W{1'b0}};
      events_at_alarm_q <= {REPLAY_POS_W{1'b0}};
    end else begin
      vfy_valid_q <= {vfy_valid_q[2:0], main_ret_valid};
      vfy_event_q <= {vfy_event_q[2:0], ret_event};
      vfy_step_d1_q <= main_ret_step;
      vfy_step_d2_q <= vfy_step_d1_q;
      vfy_step_d3_q <= vfy_step_d2_q;
      vfy_step_q <= vfy_step_d3_q;
      if (vfy) begin
        horizon_live_q <= vfy_step_q + STEP_ONE;
      end
      if (rb_start) begin
        horizon_q <= horizon_live_q;
        events_at_alarm_q <= events_q;
      end
      if (rb_start || (cmp_alarm && busy) || flt_escalated || stopped_q) begin
        stream_stop_q <= 1'b1;
      end else if (restore_done) begin
        stream_stop_q <= 1'b0;
      end
      if (validate) begin
        events_q <= {REPLAY_POS_W{1'b0}};
      end else if (vfy_event) begin
        events_q <= events_q + REPLAY_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_age_q <= {AGE_W{1'b0}};
      pend_step_q <= {CW_STEP_W{1'b0}};
      pend_undo_q <= {UNDO_POS_W{1'b0}};
      tgt_step_q <= {CW_STEP_W{1'b0}};
      tgt_undo_q <= {UNDO_POS_W{1'b0}};
      tgt_buffer_q <= 1'b0;
      head_q <= {UNDO_POS_W{1'b0}};
    end else begin
      if (rb_start) begin
        pend_q <= 1'b0;
      end else if (tap_new) begin
        pend_q <= 1'b1;
        pend_age_q <= {AGE_W{1'b0}};
        pend_step_q <= tap_step;
        pend_undo_q <= head;
      end else if (pend_q) begin
        pend_q <= !cmp_alarm && (pend_age_q != AGE_VALIDATE);
        pend_age_q <= pend_age_q + 1'b1;
      end
      if (validate) begin
        tgt_step_q   <= pend_step_q;
        tgt_undo_q   <= pend_undo_q;
        tgt_buffer_q <= !tgt_buffer_q;
      end
      if (unwind_begin) begin
        head_q <= tgt_undo_q;
      end else begin
        head_q <= head;
      end
    end
  end

  // escalation causes, each in a cycle of a rollback that has not stopped
  wire live = busy && !stopped_q && !safe_stop_q && !flt_escalated;
  wire cause_window = live && cmp_alarm && !mask_q;
  wire cause_limit = seq_q && live && (halt_count_q >= COUNT_LIMIT - 1);
  reg arm_q;
  reg answer_q;
  reg read_q;
  // the gate flags a record word in the cycle after its read, and the arm of a record that it
  // leaves unarmed reads the request word alone
  wire record_uncorr = read_q && (gate_rec_double[CW_REC_REQ] ||
      ((gate_replay_armed || !arm_q) && (|gate_rec_double)));
  wire cause_uncorr = live && (undo_err_uncorr || replay_err_uncorr || restore_uncorr_main ||
      restore_uncorr_check || record_uncorr);
  wire cause_mismatch = live && (replay_mismatch || (gate_replay_mismatch && !record_uncorr) ||
      (main_ret_valid && gate_replay_armed));
  reg cause_window_q;
  reg cause_uncorr_q;
  reg cause_mismatch_q;
  reg cause_any_q;
  reg undo_uncorr_q;

  // record mismatch in the order of the gate
  reg armed_d1_q;
  reg commit_mismatch_q;
  wire commit_mismatch = live && gate_replay_mismatch && !record_uncorr && !gate_replay_armed &&
      armed_d1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      answer_q <= 1'b0;
      read_q <= 1'b0;
      cause_window_q <= 1'b0;
      cause_uncorr_q <= 1'b0;
      cause_mismatch_q <= 1'b0;
      cause_any_q <= 1'b0;
      undo_uncorr_q <= 1'b0;
      armed_d1_q <= 1'b0;
      commit_mismatch_q <= 1'b0;
    end else begin
      undo_uncorr_q <= undo_err_uncorr;
      armed_d1_q <= gate_replay_armed;
      commit_mismatch_q <= commit_mismatch;
      arm_q <= gate_replay_arm;
      answer_q <= !main_ret_valid && (answer_q || gate_replay_armed);
      read_q <= gate_replay_arm || gate_replay_armed || (answer_q && gate_rsp_wait);
      cause_window_q <= cause_window;
      cause_uncorr_q <= cause_uncorr;
      cause_mismatch_q <= cause_mismatch;
      cause_any_q <= cause_window || cause_uncorr || cause_mismatch || u_rec.u_rb_ctl.esc_limit;
    end
  end

  // flush rule seen from the ports, halted reads k in cycle T+k
  localparam [COUNT_W:0] PARK_HALTED = 4;
  localparam [COUNT_W:0] FLUSH_HALTED = 7;
  wire [COUNT_W:0] halted = {1'b0, halt_count_q} + 1'b1;
  wire unflushed = seq_q && live && !flushed_q && !rb_flush;
  reg idle_due_q;
  reg parked_due_q;
  reg idle_seen_q;
  reg parked_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_due_q <= 1'b0;
      parked_due_q <= 1'b0;
      idle_seen_q <= 1'b0;
      parked_seen_q <= 1'b0;
    end else begin
      idle_due_q   <= unflushed && main_stat_idle;
      parked_due_q <= unflushed && core_parked && (halted >= PARK_HALTED);
      if (rb_start) begin
        idle_seen_q   <= main_stat_idle;
        parked_seen_q <= core_parked;
      end else begin
        idle_seen_q   <= idle_seen_q || main_stat_idle;
        parked_seen_q <= parked_seen_q || core_parked;
      end
    end
  end

  // one undo position and one architectural word, each chosen freely and held
  reg [UNDO_POS_W-1:0] sym_pos_q;
  reg [CW_ARCH_IDX_W-1:0] sym_word_q;

  always @(posedge clk) begin
    sym_pos_q  <= sym_pos;
    sym_word_q <= sym_word;
  end

  // unwind model
  reg entry_valid_q;
  reg [CW_TCM_WORD_ADDR_W-1:0] entry_addr_q;
  reg [CW_TCM_DATA_W-1:0] entry_data_q;
  reg unwinding_q;
  reg [UNDO_POS_W-1:0] unwind_pos_q;
  reg [UNDO_POS_W-1:0] unwind_end_q;
  reg unwind_wrote_q;
  reg unwind_held_q;
  wire unwind_write = unwind_valid && unwind_ready;
  wire [UNDO_POS_W-1:0] unwind_next = unwind_pos_q - UNDO_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      entry_addr_q <= {CW_TCM_WORD_ADDR_W{1'b0}};
      entry_data_q <= {CW_TCM_DATA_W{1'b0}};
      unwinding_q <= 1'b0;
      unwind_pos_q <= {UNDO_POS_W{1'b0}};
      unwind_end_q <= {UNDO_POS_W{1'b0}};
      unwind_wrote_q <= 1'b0;
      unwind_held_q <= 1'b0;
    end else begin
      unwind_held_q <= unwind_valid && !unwind_ready;
      if (undo_valid && (head_q == sym_pos)) begin
        entry_valid_q <= 1'b1;
        entry_addr_q  <= undo_addr;
        entry_data_q  <= undo_data;
      end
      unwind_wrote_q <= unwind_write;
      if (unwind_begin) begin
        unwinding_q  <= 1'b1;
        unwind_pos_q <= head_q;
        unwind_end_q <= tgt_undo_q;
      end else begin
        if (unwind_write) begin
          unwind_pos_q <= unwind_next;
        end
        if (unwind_done) begin
          unwinding_q <= 1'b0;
        end
      end
    end
  end

  // restore model: the tapped word of each buffer, and the checkpoint and current views of one
  // register
  localparam [CW_XLEN-1:0] RESET_MODE = {{(CW_XLEN - CW_MODE_PRIV_W) {1'b0}}, CW_PRIV_M};
  localparam [CW_XLEN-1:0] RESET_MSTATUS = 64'h0000_0002_0000_0000;
  localparam [CW_XLEN-1:0] RESET_DCSR = 64'h0000_0000_4000_0003;

  wire word_is_gpr = (sym_word >= CW_ARCH_GPR_FIRST) && (sym_word <= CW_ARCH_GPR_LAST);
  wire [CW_ARCH_IDX_W-1:0] tap_word = (sym_word < CW_ARCH_MODE) ? {CW_ARCH_IDX_W{1'b0}} :
      sym_word - CW_ARCH_MODE + 1'b1;
  wire [CW_XLEN-1:0] tap_value = main_ckpt_tap_data[tap_word*CW_XLEN+:CW_XLEN];
  reg [CW_XLEN-1:0] image_value;
  reg buffer0_image_q;
  reg [CW_XLEN-1:0] buffer0_q;
  reg [CW_XLEN-1:0] buffer1_q;
  reg [CW_XLEN-1:0] gpr_ckpt_q;
  reg [CW_XLEN-1:0] gpr_live_q;
  reg [1:0] rd_valid_q;
  reg [CW_REG_IDX_W-1:0] rd_d1_q;
  reg [CW_REG_IDX_W-1:0] rd_q;
  reg [CW_XLEN-1:0] rd_data_d1_q;
  reg [CW_XLEN-1:0] rd_data_q;
  reg [CW_TRAP_KIND_W-1:0] rd_kind_d1_q;
  reg [CW_TRAP_KIND_W-1:0] rd_kind_q;
  wire gpr_write = vfy && rd_valid_q[1] && (rd_kind_q == CW_TRAP_NONE) &&
      ({1'b0, rd_q} == sym_word);
  wire [CW_XLEN-1:0] gpr_now = gpr_write ? rd_data_q : gpr_live_q;

  always @(*) begin
    case (sym_word)
      CW_ARCH_PC: image_value = {{(CW_XLEN - CW_ADDR_W) {1'b0}}, cfg_boot_addr};
      CW_ARCH_MODE: image_value = RESET_MODE;
      CW_ARCH_MSTATUS: image_value = RESET_MSTATUS;
      CW_ARCH_DCSR: image_value = RESET_DCSR;
      default: image_value = {CW_XLEN{1'b0}};
    endcase
  end

  wire [CW_XLEN-1:0] buffer_value = tgt_buffer_q ? buffer1_q :
      (buffer0_image_q ? image_value : buffer0_q);
  wire [CW_XLEN-1:0] expect_value = (word_is_gpr ? gpr_ckpt_q : buffer_value) & KEPT_MASK;
  wire [CW_TCM_CHECK_W-1:0] expect_check;

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_expect_enc (
      .enc_data (expect_value),
      .enc_addr (sym_word),
      .enc_check(expect_check)
  );

  reg [CW_RESTORE_CODE_W-1:0] expect_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer0_image_q <= 1'b1;
      gpr_ckpt_q <= {CW_XLEN{1'b0}};
      gpr_live_q <= {CW_XLEN{1'b0}};
      rd_valid_q <= 2'b00;
      rd_kind_d1_q <= CW_TRAP_NONE;
      rd_kind_q <= CW_TRAP_NONE;
    end else begin
      rd_valid_q <= {rd_valid_q[0], cmp_ret_rd_we};
      rd_kind_d1_q <= cmp_ret_trap_kind;
      rd_kind_q <= rd_kind_d1_q;
      if (main_ckpt_tap_valid && !pend_q && tgt_buffer_q) begin
        buffer0_image_q <= 1'b0;
      end
      if (validate) begin
        gpr_ckpt_q <= gpr_now;
      end
      if (restore_done) begin
        gpr_live_q <= gpr_ckpt_q;
      end else begin
        gpr_live_q <= gpr_now;
      end
    end
  end

  // data words carry no reset
  always @(posedge clk) begin
    rd_d1_q <= cmp_ret_rd;
    rd_q <= rd_d1_q;
    rd_data_d1_q <= cmp_ret_rd_data;
    rd_data_q <= rd_data_d1_q;
    expect_code_q <= {expect_check, expect_value};
    if (main_ckpt_tap_valid && !pend_q) begin
      if (tgt_buffer_q) begin
        buffer0_q <= tap_value;
      end else begin
        buffer1_q <= tap_value;
      end
    end
  end

  // design state for the restore lemmas
  localparam KEPT_W = CW_TCM_CHECK_W + RESTORE_DATA_W;
  localparam [CW_ARCH_IDX_W-1:0] PC_INDEX = CW_ARCH_PC;
  wire ckpt_await = u_rec.u_ckpt.await_q;
  wire [AGE_W-1:0] ckpt_await_age = u_rec.u_ckpt.await_age_q;
  wire ckpt_req_sent = u_rec.u_ckpt.req_sent_q;
  wire ckpt_rollback = u_rec.u_ckpt.rb_active_q;
  wire rb_flushed = u_rec.u_rb_ctl.flushed_q;
  wire [2:0] rb_delay = u_rec.u_rb_ctl.delay_q;
  wire [UNDO_POS_W-1:0] undo_count = u_rec.u_undo.count_q;
  wire [COUNT_W-1:0] rb_count = u_rec.u_rb_ctl.count_q;
  wire [UNDO_POS_W-1:0] in_flight = {{(UNDO_POS_W - 1) {1'b0}}, store_q[0]} +
      {{(UNDO_POS_W - 1) {1'b0}}, store_q[1]};
  localparam [UNDO_POS_W-1:0] UNDO_FULL = UNDO_DEPTH;
  wire csr_image = u_rec.u_ckpt.u_csr.reset_image_q;
  wire [KEPT_W-1:0] csr_buffer0 = u_rec.u_ckpt.u_csr.g_buffer[0].codes_q;
  wire [KEPT_W-1:0] csr_buffer1 = u_rec.u_ckpt.u_csr.g_buffer[1].codes_q;
  wire [KEPT_W-1:0] shadow_view0[1:RESTORE_WORDS-1];
  wire [KEPT_W-1:0] shadow_view1[1:RESTORE_WORDS-1];
  wire [RESTORE_WORDS-1:1] shadow_sel;
  wire [RESTORE_WORDS-1:1] shadow_dirty;
  wire [RESTORE_WORDS-1:1] shadow_reset;

  genvar shadow_reg;
  generate
    for (shadow_reg = 1; shadow_reg < RESTORE_WORDS; shadow_reg = shadow_reg + 1) begin : g_shadow
      assign shadow_view0[shadow_reg] = u_rec.u_ckpt.u_shadow.g_reg[shadow_reg].view0_q;
      assign shadow_view1[shadow_reg] = u_rec.u_ckpt.u_shadow.g_reg[shadow_reg].view1_q;
      assign shadow_sel[shadow_reg]   = u_rec.u_ckpt.u_shadow.g_reg[shadow_reg].view_sel_q;
      assign shadow_dirty[shadow_reg] = u_rec.u_ckpt.u_shadow.g_reg[shadow_reg].dirty_q;
      assign shadow_reset[shadow_reg] = u_rec.u_ckpt.u_shadow.g_reg[shadow_reg].reset_view_q;
    end
  endgenerate

  // chosen register views and model codes
  wire [CW_REG_IDX_W-1:0] sym_reg = sym_word[CW_REG_IDX_W-1:0];
  wire [KEPT_W-1:0] sym_ckpt_view = shadow_sel[sym_reg] ? shadow_view1[sym_reg] :
      shadow_view0[sym_reg];
  wire [KEPT_W-1:0] sym_live_view = shadow_sel[sym_reg] ? shadow_view0[sym_reg] :
      shadow_view1[sym_reg];
  wire [CW_TCM_CHECK_W-1:0] gpr_ckpt_check;
  wire [CW_TCM_CHECK_W-1:0] gpr_live_check;
  wire [CW_TCM_CHECK_W-1:0] buffer0_check;
  wire [CW_TCM_CHECK_W-1:0] buffer1_check;

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_ckpt_enc (
      .enc_data (gpr_ckpt_q & KEPT_MASK),
      .enc_addr (sym_word),
      .enc_check(gpr_ckpt_check)
  );

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_live_enc (
      .enc_data (gpr_live_q & KEPT_MASK),
      .enc_addr (sym_word),
      .enc_check(gpr_live_check)
  );

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_buffer0_enc (
      .enc_data (buffer0_q & KEPT_MASK),
      .enc_addr (PC_INDEX),
      .enc_check(buffer0_check)
  );

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_buffer1_enc (
      .enc_data (buffer1_q & KEPT_MASK),
      .enc_addr (PC_INDEX),
      .enc_check(buffer1_check)
  );

  wire [KEPT_W-1:0] gpr_ckpt_code = {gpr_ckpt_check, gpr_ckpt_q[RESTORE_DATA_W-1:0]};
  wire [KEPT_W-1:0] gpr_live_code = {gpr_live_check, gpr_live_q[RESTORE_DATA_W-1:0]};
  wire [KEPT_W-1:0] buffer0_code = {buffer0_check, buffer0_q[RESTORE_DATA_W-1:0]};
  wire [KEPT_W-1:0] buffer1_code = {buffer1_check, buffer1_q[RESTORE_DATA_W-1:0]};
  wire [KEPT_W-1:0] csr_target = tgt_buffer_q ? csr_buffer1 : csr_buffer0;
  wire [KEPT_W-1:0] csr_other = tgt_buffer_q ? csr_buffer0 : csr_buffer1;
  wire [KEPT_W-1:0] model_target = tgt_buffer_q ? buffer1_code : buffer0_code;
  wire [KEPT_W-1:0] model_other = tgt_buffer_q ? buffer0_code : buffer1_code;
  wire [CW_RESTORE_CODE_W-1:0] read_code = u_rec.u_ckpt.rst_is_gpr ? u_rec.u_ckpt.shadow_code :
      u_rec.u_ckpt.csr_code;
  wire read_sym = u_rec.u_ckpt.rst_in_range && (u_rec.rst_index == sym_word);

  // replay log state for the lemmas
  function event_class;
    input valid;
    input read;
    input [CW_TRAP_KIND_W-1:0] kind;
    input [CW_CAUSE_W-1:0] cause;
    begin
      event_class = valid && ((read && (kind == CW_TRAP_NONE)) || (kind == CW_TRAP_INTERRUPT) ||
          ((kind == CW_TRAP_DEBUG) && (cause == CW_DEBUG_CAUSE_HALTREQ)));
    end
  endfunction

  wire replay_halt = u_rec.u_replay.halt_q;
  wire replay_lost_q = u_rec.u_replay.lost_q;
  wire [REPLAY_POS_W-1:0] replay_vpos = u_rec.u_replay.vpos_q;
  wire [REPLAY_POS_W-1:0] replay_end_pos = u_rec.u_replay.end_q;
  wire [3:0] stage_event = {
    event_class(
        u_rec.vfy_valid_q, u_rec.vfy_input_read_q, u_rec.vfy_trap_kind_q, u_rec.vfy_trap_cause_q
    ),
    event_class(
        u_rec.late_valid_q, u_rec.late_input_read_q, u_rec.late_trap_kind_q, u_rec.late_trap_cause_q
    ),
    event_class(cmp_ret_valid, cmp_ret_input_read, cmp_ret_trap_kind, cmp_ret_trap_cause),
    event_class(skew_valid_q, skew_input_read_q, skew_trap_kind_q, skew_trap_cause_q)
  };
  wire [REPLAY_POS_W-1:0] replay_fetch = u_rec.u_replay.fetch_q;
  wire replay_pending = u_rec.u_replay.fetch_pending_q;
  wire [1:0] replay_streamed = u_rec.u_replay.stream_valid_q;
  wire replay_read_held = u_rec.u_replay.read_valid_q;
  wire replay_event_held = u_rec.u_replay.event_valid_q;
  wire [REPLAY_POS_W-1:0] replay_held = {{(REPLAY_POS_W - 1) {1'b0}}, replay_pending} +
      {{(REPLAY_POS_W - 1) {1'b0}}, replay_streamed[0]} +
      {{(REPLAY_POS_W - 1) {1'b0}}, replay_streamed[1]} +
      {{(REPLAY_POS_W - 1) {1'b0}}, replay_read_held} +
      {{(REPLAY_POS_W - 1) {1'b0}}, replay_event_held};
  reg [3:0] quiet_q;
  localparam [REPLAY_POS_W-1:0] REPLAY_FULL = REPLAY_DEPTH;

  // entries stored or reserved, as the log computes its hold level and without its wrap
  wire [3:0] replay_marks = u_rec.u_replay.pend_q;
  wire [REPLAY_POS_W:0] replay_marked = {{REPLAY_POS_W{1'b0}}, replay_marks[0]} +
      {{REPLAY_POS_W{1'b0}}, replay_marks[1]} + {{REPLAY_POS_W{1'b0}}, replay_marks[2]} +
      {{REPLAY_POS_W{1'b0}}, replay_marks[3]};
  wire [REPLAY_POS_W:0] replay_reserved_all = {1'b0, u_rec.u_replay.stored_q} + replay_marked;
  wire [REPLAY_POS_W-1:0] replay_reserved = replay_reserved_all[REPLAY_POS_W-1:0];
  wire [3:0] age_mask = (4'd2 << pend_age_q) - 4'd1;
  reg [REPLAY_POS_W-1:0] base_q;
  wire unmarked_0 = vfy_event_q[0] && !quiet_q[0];
  wire unmarked_1 = vfy_event_q[1] && !quiet_q[1];
  wire unmarked_2 = vfy_event_q[2] && !quiet_q[2];
  wire unmarked_3 = vfy_event_q[3] && !quiet_q[3];
  wire [REPLAY_POS_W-1:0] unmarked = {{(REPLAY_POS_W - 1) {1'b0}}, unmarked_0} +
      {{(REPLAY_POS_W - 1) {1'b0}}, unmarked_1} + {{(REPLAY_POS_W - 1) {1'b0}}, unmarked_2} +
      {{(REPLAY_POS_W - 1) {1'b0}}, unmarked_3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 4'hf;
      base_q  <= {REPLAY_POS_W{1'b0}};
    end else begin
      quiet_q <= rb_start ? 4'd0 : {quiet_q[2:0], !rb_replay_active && !replay_halt};
      if (validate) begin
        base_q <= {REPLAY_POS_W{1'b0}};
      end else if (replay_start) begin
        base_q <= events_q;
      end
    end
  end

  // undo log state for the unwind lemmas
  localparam UNDO_CODE_W = ENTRY_W + CW_TCM_CHECK_W * 2;
  localparam UNDO_INDEX_W = UNDO_POS_W - 1;
  wire log_busy = u_rec.u_undo.busy_q;
  wire log_stopped = u_rec.u_undo.stopped_q;
  wire log_pending = u_rec.u_undo.read_pending_q;
  wire [1:0] log_queue = u_rec.u_undo.queue_valid_q;
  wire [UNDO_POS_W-1:0] log_target = u_rec.u_undo.target_q;
  wire [UNDO_POS_W-1:0] log_read_end = u_rec.u_undo.read_end_q;
  wire [UNDO_POS_W-1:0] log_read_pos = u_rec.u_undo.read_pos_q;
  wire [UNDO_POS_W-1:0] log_ahead = {{(UNDO_POS_W - 1) {1'b0}}, log_queue[0]} +
      {{(UNDO_POS_W - 1) {1'b0}}, log_queue[1]} + {{(UNDO_POS_W - 1) {1'b0}}, log_pending};
  wire [UNDO_POS_W-1:0] entry_top = log_busy ? unwind_pos_q : head_q;
  wire entry_live = (sym_pos - tgt_undo_q) < (entry_top - tgt_undo_q);
  wire [CW_TCM_CHECK_W-1:0] entry_data_check;
  wire [CW_TCM_CHECK_W-1:0] entry_addr_check;

  cw_secded_enc #(
      .ADDR_W(UNDO_POS_W + 1)
  ) u_entry_data_enc (
      .enc_data (entry_data_q),
      .enc_addr ({1'b0, sym_pos}),
      .enc_check(entry_data_check)
  );

  cw_secded_enc #(
      .ADDR_W(UNDO_POS_W + 1)
  ) u_entry_addr_enc (
      .enc_data ({{(CW_TCM_DATA_W - CW_TCM_WORD_ADDR_W) {1'b0}}, entry_addr_q}),
      .enc_addr ({1'b1, sym_pos}),
      .enc_check(entry_addr_check)
  );

  wire [UNDO_CODE_W-1:0] entry_code = {
    entry_addr_check, entry_addr_q, entry_data_check, entry_data_q
  };
`ifdef CW_FORMAL_UNDO_KEPT
  wire [UNDO_DEPTH*UNDO_CODE_W-1:0] undo_image = u_rec.u_undo.u_ram.g_stored.ram_image;
  wire [UNDO_INDEX_W-1:0] sym_index = sym_pos[UNDO_INDEX_W-1:0];
  wire [UNDO_CODE_W-1:0] entry_stored = undo_image[sym_index*UNDO_CODE_W+:UNDO_CODE_W];
`endif

  // rollback shapes for the cover points
  reg [UNDO_POS_W-1:0] unwind_count_q;
  reg fallback_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwind_count_q <= {UNDO_POS_W{1'b0}};
      fallback_q <= 1'b0;
    end else begin
      if (unwind_start) begin
        unwind_count_q <= head_q - tgt_undo_q;
      end
      if (rb_start) begin
        fallback_q <= pend_q;
      end
    end
  end

  // environment
  always @* begin
    if (init_q) begin
      u_start_in_reset : assume (!rst_n && !por_rst_n);
    end
    if (!por_rst_n) begin
      u_por_resets : assume (!rst_n);
    end
    u_word_range : assume (sym_word <= LAST_WORD);
    if (!init_q) begin
      u_held : assume ((sym_pos == sym_pos_q) && (sym_word == sym_word_q));
    end
    u_interval_small :
    assume ((cfg_ckpt_interval_low >= 1) && (cfg_ckpt_interval_low <= INTERVAL_MAX));
    if (rst_n) begin
      u_alarm_unmasked : assume (!cmp_alarm || !mask_q);
      u_steps_count : assume (!main_ret_valid || (main_ret_step == next_step_q));
      u_steps_room : assume (next_step_q < STEP_TOP);
      u_tap_requested : assume (!main_ckpt_tap_valid || (req_out_q && !main_ret_valid));
      u_tap_step : assume (!main_ckpt_tap_valid || (tap_step == next_step_q));
      u_flushed_quiet : assume (!flushed_q || !seq_q || (!main_ret_valid && !main_ckpt_tap_valid));
      u_undo_accepted : assume (!store_accept || (undo_ready && !(flushed_q && seq_q)));
      u_replay_hold : assume (!(ret_event && rb_input_hold && hold_q));
      u_restore_main : assume (!restore_uncorr_main || rb_restore_valid);
      u_restore_check : assume (!restore_uncorr_check || restore_valid_d2_q);

      // gate_replay_mismatch stays free, because the gate raises it in the cycle after the armed
      // commit, when gate_replay_armed has already dropped, or later while the access waits
    end
    if ((PROOF == PROOF_COVER) || (PROOF == PROOF_COVER_DEEP)) begin
      u_cover_data :
      assume ((cmp_ret_rd_data == {CW_XLEN{1'b0}}) && (undo_data == {CW_TCM_DATA_W{1'b0}}) &&
          (main_ckpt_tap_data[CW_TAP_W-1:(TAP_STEP_WORD+1)*CW_XLEN] == {(CW_TAP_W - (TAP_STEP_WORD + 1) * CW_XLEN) {1'b0}}) &&
          (main_ckpt_tap_data[TAP_STEP_WORD*CW_XLEN-1:0] == {(TAP_STEP_WORD * CW_XLEN) {1'b0}}));
    end
    if (rst_n && (PROOF == PROOF_COVER_DEEP)) begin
      u_deep_quiet :
      assume (!store_accept && unwind_ready && main_stat_idle && !safe_state && !gate_replay_armed &&
          !(|gate_rec_double) && !restore_uncorr_main && !restore_uncorr_check && !gate_ckpt_req);
      u_deep_clean : assume (!undo_dec_error);
    end
    if (LOG_ERRORS == 0) begin
      u_undo_decodes : assume (!undo_dec_error);
      u_replay_decodes : assume (!replay_dec_error);
`ifndef CW_FORMAL_FREE_RAM
      u_undo_clean : assume (undo_flip == {(ENTRY_W + CW_TCM_CHECK_W * 2) {1'b0}});
`endif
    end
  end

  // properties
  always @* begin
    if (rst_n && (PROOF == PROOF_SEQUENCE)) begin
      // halt, mask and order of the steps
      a_start_on_alarm : assert (!rb_start || (cmp_alarm && rb_halt && cmp_mask));
      a_halt_masked : assert (!rb_halt || cmp_mask);
      a_halt_held :
      assert (!seq_q || rb_halt || (unwind_ended_q && restore_ended_q && replay_started_q));
      a_mask_held : assert (!seq_q || cmp_mask || !rb_halt);
      a_flush_once : assert (!rb_flush || (seq_q && !flushed_q));
      a_unwind_after_flush : assert (!unwind_start || (seq_q && flushed_q && !unwind_started_q));
      a_restore_after_flush : assert (!rb_restore_valid || (seq_q && flushed_q));
      a_restore_order : assert (!rb_restore_valid || ({1'b0, rb_restore_index} == words_q));
      a_restore_all : assert (!restore_done || (words_q == WORDS));
      a_replay_after_restore : assert (!replay_start || (restore_ended_q && unwind_ended_q));
      a_unwind_done_once : assert (!unwind_done || (unwind_started_q && !unwind_ended_q));

      // flush between T+2 and T+8
      a_flush_early : assert (!rb_flush || (seq_q && (halted >= 2)));
      a_flush_idle : assert (!idle_due_q || rb_flush);
      a_flush_parked : assert (!parked_due_q || rb_flush);
      a_flush_forced : assert (!unflushed || (halted <= FLUSH_HALTED));
    end
    if (rst_n && (PROOF == PROOF_TARGET)) begin
      // target selection
      a_validate : assert (valid_pulse == validate);
      a_target_step : assert (target_step == tgt_step_q);
      a_target_buffer : assert (newest == tgt_buffer_q);
      a_tap_other_buffer : assert (!tap_write || (tap_buffer != tgt_buffer_q));
    end
    if (rst_n && REPLAY_LEMMAS) begin
      a_stream_stops : assert (!vfy || vfy_expect);
      // replay from the target to the horizon
      a_horizon : assert (!seq_q || (replay_horizon == horizon_q));
      a_replay_end_at_horizon : assert (!replay_end || at_horizon_q || flat_q[1]);
      a_replay_in_window : assert (!rb_replay_active || window_q || seq_q);
      a_replay_stopped : assert (!(flt_escalated || stopped_q || safe_stop_q) || !rb_replay_active);
      a_replay_before_horizon :
      assert (!(rb_replay_active && main_ret_valid) || (main_ret_step < horizon_q));

      // stream and replay lemmas
      l_verified_valid :
      assert (vfy_valid_q == {u_rec.vfy_valid_q, u_rec.late_valid_q, cmp_ret_valid, skew_valid_q});
      l_stream_stop : assert (!stream_stop_q || u_rec.u_rb_ctl.stop_q || restore_done);
      l_halted_empty :
      assert (!(seq_q && ((rb_state == RB_RESTORE) || (rb_state == RB_SETUP))) ||
          (vfy_valid_q == 4'd0));
      l_replay_horizon :
      assert ((u_rec.u_replay.start_check_q == flat_q[0]) && (!rb_replay_active ||
          (u_rec.u_replay.horizon_last_q + STEP_ONE == horizon_q)));
      l_replay_steps :
      assert (!rb_replay_active || (seq_q ? (target_step < horizon_q) : (next_step_q < horizon_q)));
      l_replay_flushed : assert (!(rb_replay_active && seq_q) || flushed_q);
      l_replay_tap : assert (!(rb_replay_active && pend_q) || (pend_step_q < horizon_q));
      l_replay_start :
      assert (!replay_start || (seq_q && ((rb_state == RB_SETUP) || (rb_state == RB_STOP))));
    end
    if (rst_n && (PROOF == PROOF_REPLAY_KEPT)) begin
      a_replay_kept : assert (!replay_lost);

      // hold level lemmas
      l_full_level : assert (replay_full == (replay_reserved >= REPLAY_FULL - REPLAY_ONE));
      l_reserved_room : assert ((rb_state == RB_STOP) || (replay_reserved_all <= REPLAY_DEPTH));
      l_hold_seen :
      assert ((rb_state == RB_STOP) || (replay_reserved_all < REPLAY_DEPTH) || hold_q ||
          rb_replay_active || replay_halt || u_rec.u_replay.mismatch);
      l_vpos_in_log :
      assert ((rb_state == RB_STOP) ||
          (replay_vpos - target_replay <= replay_end_pos - target_replay));
      l_replay_last :
      assert (!rb_replay_active ||
          (u_rec.u_replay.last_q == ((seq_q ? target_step : next_step_q) + STEP_ONE == horizon_q)));
    end
    if (rst_n && LOG_LEMMAS) begin
      a_replay_from :
      assert (!replay_started_q || !seq_q || (replay_remain == events_at_alarm_q) ||
          !rb_replay_active);

      // replay position lemmas
      l_event_stages : assert (vfy_event_q == stage_event);
      l_marks : assert (u_rec.u_replay.pend_q == (vfy_event_q & quiet_q));
      l_positions :
      assert ((rb_state == RB_STOP) || replay_lost_q ||
          (replay_vpos - target_replay == events_q - base_q));
      l_idle_log :
      assert ((rb_state != RB_IDLE) || (!rb_replay_active && !replay_halt && (quiet_q == 4'hf) &&
          (replay_end_pos == replay_vpos) && (base_q == {REPLAY_POS_W{1'b0}})));
      l_halted_quiet : assert (!seq_q || !pend_q);
      l_resumed_log :
      assert (!(replay_started_q && ((rb_state == RB_SETUP) || (rb_state == RB_RESUME) ||
          (rb_state == RB_WINDOW))) || !replay_halt);
      l_fetched :
      assert (!rb_replay_active || ((quiet_q == 4'd0) && !u_rec.u_replay.write_q &&
          (replay_remain == replay_end_pos - replay_fetch + replay_held) &&
          (replay_end_pos - replay_fetch <= replay_remain)));
      l_stored :
      assert ((u_rec.u_replay.tail_q == target_replay) &&
          (u_rec.u_replay.stored_q == replay_end_pos - target_replay) &&
          ((rb_state == RB_STOP) || (u_rec.u_replay.stored_q <= REPLAY_FULL)));
      l_replayed_log :
      assert (!(replay_started_q && ((rb_state == RB_SETUP) || (rb_state == RB_RESUME) ||
          (rb_state == RB_WINDOW))) || u_rec.u_replay.mismatch ||
          ((replay_end_pos - replay_vpos == replay_remain + unmarked) &&
          (replay_remain <= REPLAY_FULL) && (replay_end_pos - replay_vpos <= REPLAY_FULL) &&
          (rb_replay_active || u_rec.u_replay.start_check_q || u_rec.u_replay.start_lost_q ||
          (replay_remain == {REPLAY_POS_W{1'b0}}))));
      l_window_tap :
      assert (!(window_q && (rb_state != RB_STOP) && pend_q && (pend_step_q >= horizon_q)) ||
          (!rb_replay_active &&
          !replay_halt && ((quiet_q | ~age_mask) == 4'hf)));
      l_halted_log :
      assert (!(seq_q && !replay_started_q && (rb_state != RB_STOP)) || (replay_halt &&
          !rb_replay_active && (replay_end_pos == replay_vpos) &&
          (base_q == {REPLAY_POS_W{1'b0}}) && (events_q == events_at_alarm_q)));
    end
    if (rst_n && (PROOF == PROOF_PROGRESS)) begin
      a_alarm_taken : assert (!(alarm_free && !busy && !safe_state) || rb_start);
      a_halt_bound :
      assert (!seq_q || stopped_q || safe_stop_q || flt_escalated || (halt_count_q <= COUNT_LIMIT));
    end
    if (rst_n && LEMMAS) begin
      // controller phase lemmas
      l_phase_idle :
      assert ((rb_state <= RB_STOP) && ((rb_state != RB_IDLE) || (!seq_q && !window_q)));
      l_phase_halted :
      assert (!((rb_state == RB_HALT) || (rb_state == RB_RESTORE) || (rb_state == RB_SETUP)) ||
          (seq_q && !window_q));
      l_stream_open :
      assert ((u_rec.u_rb_ctl.mask_q == rb_halt_state) && (u_rec.u_rb_ctl.stop_q ==
          ((rb_state == RB_HALT) || (rb_state == RB_RESTORE) || (rb_state == RB_STOP))));
      l_flush_pulse :
      assert ((!rb_flush || (seq_q && !flushed_q && rb_flushed && ((rb_state == RB_STOP) ||
          ((rb_state == RB_HALT) && (rb_delay == 3'd4))))) &&
          (!((rb_state == RB_HALT) && !rb_flushed) || !flushed_q));
      l_flush_seen :
      assert (!((rb_state == RB_HALT) && rb_flushed) || ((rb_delay <= 3'd4) &&
          ((rb_delay != 3'd4) || rb_flush) && ((rb_delay > 3'd3) || flushed_q)));
      l_flush_count :
      assert (!((rb_state == RB_HALT) && !rb_flushed) ||
          ((halted <= FLUSH_HALTED) && (rb_delay == halted[2:0])));
      l_phase_flushed :
      assert (!(seq_q && ((rb_state == RB_RESTORE) || (rb_state == RB_SETUP) ||
          (rb_state == RB_RESUME))) || flushed_q);
      l_phase_resume :
      assert ((rb_state != RB_RESUME) || ((seq_q != window_q) && !(window_q && retired_q)));
      l_phase_window : assert ((rb_state != RB_WINDOW) || (window_q && !seq_q && retired_q));
      l_phase_stop : assert ((rb_state == RB_STOP) == (stopped_q || safe_stop_q || flt_escalated));
      l_phase_count :
      assert (!seq_q || (rb_state == RB_STOP) || ((halt_count_q == rb_count) &&
          (rb_count <= COUNT_LIMIT)));
      l_rb_count : assert (!u_rec.stat_rollback || (rb_count <= COUNT_LIMIT));
      l_verified_step :
      assert ((vfy_step_d1_q == skew_step_q) && (vfy_step_d2_q == cmp_ret_step) &&
          (vfy_step_d3_q == u_rec.late_step_q) && (vfy_step_q == u_rec.vfy_step_q));
      l_horizon :
      assert ((horizon_live_q == u_rec.u_rb_ctl.horizon_live_q) &&
          (horizon_q == u_rec.u_rb_ctl.horizon_q));
    end
    if (rst_n && ((PROOF == PROOF_UNDO) || (PROOF == PROOF_UNWIND))) begin
      a_target_undo : assert (target_undo == tgt_undo_q);
      a_undo_head : assert (undo_busy || (undo_head_q == head_q));
      a_undo_taken : assert (!undo_valid || undo_write);
      a_unwind_to_target : assert (!unwind_start || (unwind_to == tgt_undo_q));

      // undo position lemmas
      l_tap_undo : assert (!pend_q || (pend_undo_q == u_rec.u_ckpt.tap_undo_q));
      l_tail : assert (u_rec.u_undo.tail_q == tgt_undo_q);
      l_count : assert (undo_count == undo_head_q - u_rec.u_undo.tail_q);
      l_room : assert (undo_busy || (undo_count + in_flight <= UNDO_FULL));
      l_tap_in_log : assert (!pend_q || (pend_undo_q - tgt_undo_q <= head_q - tgt_undo_q));
      l_unwind_quiet :
      assert (!(undo_busy || unwind_start) || ((store_q == 2'b00) && flushed_q && seq_q &&
          ckpt_rollback));
      l_unwind_target :
      assert (!undo_busy || ((u_rec.u_undo.target_q == tgt_undo_q) && (head_q == tgt_undo_q)));
      l_drain :
      assert (!((rb_state == RB_HALT) && rb_flushed) || ((rb_delay <= 3'd4) &&
          ((rb_delay != 3'd4) || rb_flush) && ((rb_delay > 3'd3) || flushed_q) &&
          ((rb_delay > 3'd2) || !store_q[0]) && ((rb_delay > 3'd1) || (store_q == 2'b00))));
      l_restore_quiet :
      assert (!((rb_state == RB_RESTORE) || (rb_state == RB_SETUP)) ||
          (flushed_q && (store_q == 2'b00)));
    end
    if (rst_n && LEMMAS) begin
      // checkpoint engine lemmas
      l_await :
      assert ((pend_q == ckpt_await) && (!pend_q || ((pend_age_q == ckpt_await_age) &&
          (pend_step_q == u_rec.u_ckpt.tap_step_q))));
      l_request : assert ((req_out_q == ckpt_req_sent) && !(pend_q && req_out_q));
      l_target : assert ((tgt_buffer_q == newest) && (tgt_step_q == target_step));
      l_restore_count :
      assert (!((rb_state == RB_RESTORE) || rb_restore_valid) || ((rb_state == RB_RESTORE) &&
          ({1'b0, u_rec.u_rb_ctl.word_q} == words_q + {{CW_ARCH_IDX_W{1'b0}}, rb_restore_valid}) &&
          (!rb_restore_valid || (rb_restore_index + 1'b1 == u_rec.u_rb_ctl.word_q)) &&
          (words_q <= WORDS) && (u_rec.u_rb_ctl.restore_busy_q == (words_q +
          {{CW_ARCH_IDX_W{1'b0}}, rb_restore_valid} < WORDS))));
      l_halt_phase :
      assert (((rb_state != RB_HALT) || (!unwind_started_q && !unwind_ended_q &&
          !restore_ended_q && (words_q == {(CW_ARCH_IDX_W + 1) {1'b0}}))) &&
          (!unwind_start || (rb_state == RB_RESTORE)));
      l_unwind_busy :
      assert (!((rb_state == RB_RESTORE) && (undo_busy || unwind_start || unwind_done)) ||
          u_rec.u_rb_ctl.unwind_busy_q);
      l_unwind_state :
      assert (!(undo_busy || unwind_start) || (rb_state == RB_RESTORE) || (rb_state == RB_STOP));
      l_setup :
      assert ((rb_state != RB_SETUP) || (u_rec.u_rb_ctl.setup_first_q ?
          (!replay_started_q && !replay_start) : (replay_start || replay_started_q)));
      l_started :
      assert ((!((rb_state == RB_HALT) || (rb_state == RB_RESTORE)) || !replay_started_q) &&
          (!((rb_state == RB_RESUME) || (rb_state == RB_WINDOW)) || replay_started_q));
      l_restore_phase :
      assert (((rb_state != RB_RESTORE) || ((unwind_started_q || unwind_start) &&
          !restore_ended_q && (u_rec.u_rb_ctl.unwind_busy_q != unwind_ended_q))) &&
          ((rb_state == RB_RESTORE) || !u_rec.u_rb_ctl.unwind_busy_q));
      l_setup_phase :
      assert (!(seq_q && ((rb_state == RB_SETUP) || (rb_state == RB_RESUME))) ||
          (unwind_ended_q && (restore_ended_q || restore_done)));
      l_unwind_phase :
      assert (!(undo_busy || unwind_done) || (seq_q && unwind_started_q && !unwind_ended_q));
      l_tap_retired : assert (!pend_q || !vfy_valid_q[pend_age_q]);
      l_unflushed : assert (!(seq_q && !flushed_q) || ckpt_rollback);
      l_rollback_quiet : assert (!ckpt_rollback || (!ckpt_req_sent && !pend_q));
      l_restore_active :
      assert (!(restore_done || (rb_state == RB_HALT) || (rb_state == RB_RESTORE)) ||
          ckpt_rollback);
      l_halted :
      assert (!((rb_state == RB_HALT) || (rb_state == RB_RESTORE) ||
          (rb_state == RB_SETUP)) || seq_q);
    end
    if (rst_n && (PROOF == PROOF_ESCALATE)) begin
      a_window_bit : assert (!cause_window_q || (flt_escalated && flt_rb_window));
      a_uncorr_bit : assert (!cause_uncorr_q || (flt_escalated && flt_log_uncorr));
      a_mismatch_bit : assert (!cause_mismatch_q || (flt_escalated && flt_rb_mismatch));
      a_limit_cause : assert (!flt_rb_limit || cause_any_q);
      a_escalation_cause : assert (!flt_escalated || cause_any_q);
      a_stopped_halted : assert (!stopped_q || (rb_halt && cmp_mask));
      a_stopped_quiet : assert (!stopped_q || !(rb_restore_valid || replay_start || rb_flush));

      // record arm and stop lemmas
      l_arm : assert (arm_q == u_rec.u_rb_ctl.rec_armed_q);
      l_answer : assert (answer_q == u_rec.u_rb_ctl.rec_answer_q);
      l_record_read : assert (read_q == u_rec.u_rb_ctl.rec_read_q);
      l_stop_restore : assert ((rb_state != RB_STOP) || !u_rec.u_rb_ctl.restore_busy_q);
    end
    if (rst_n && (PROOF == PROOF_UNWIND)) begin
      a_unwind_only : assert (!unwind_valid || unwinding_q);
      a_unwind_bound : assert (!unwind_write || (unwind_pos_q != unwind_end_q));
      a_unwind_entry :
      assert (!(unwind_write && (unwind_next == sym_pos)) ||
          (entry_valid_q && (unwind_addr == entry_addr_q) && (unwind_data == entry_data_q)));
      a_unwind_all : assert (!unwind_done || (unwind_pos_q == unwind_end_q));
      a_unwind_steady :
      assert (!(unwinding_q && unwind_wrote_q && (unwind_pos_q != unwind_end_q)) || unwind_valid ||
          flt_escalated || stopped_q || safe_stop_q);
    end
`ifdef CW_FORMAL_UNDO_KEPT
    if (rst_n && (PROOF == PROOF_UNWIND)) begin
      // after an escalation only a write already presented may complete
      a_unwind_stopped :
      assert (!((flt_escalated || stopped_q || safe_stop_q) && unwind_valid) || unwind_held_q);

      // unwind walk lemmas
      l_unwinding :
      assert (!log_busy || (unwinding_q && (unwind_end_q == tgt_undo_q) &&
          (log_target == tgt_undo_q)));
      l_queue_busy : assert ((log_queue == 2'b00) || log_busy);
      l_walk :
      assert (!log_busy || log_stopped || ((log_read_end == unwind_pos_q - log_ahead) &&
          (log_ahead <= unwind_pos_q - tgt_undo_q) &&
          (!log_pending || (log_read_pos == log_read_end)) &&
          (!log_queue[0] || (unwind_pos_q - tgt_undo_q < 4'd2) || (log_ahead >= 4'd2))));
      l_walk_stopped :
      assert (!log_stopped || (log_busy && !log_queue[1] && (!log_queue[0] ||
          (unwind_held_q && (unwind_pos_q != tgt_undo_q)))));
      l_stop_seen :
      assert ((flt_escalated || stopped_q || safe_stop_q) ? (log_stopped || (log_queue == 2'b00)) :
          !log_stopped);
      l_walk_done : assert (!unwind_done || (unwinding_q && (unwind_pos_q == tgt_undo_q)));
      l_entry_kept : assert (!entry_live || (entry_valid_q && (entry_stored == entry_code)));
      l_entry_read :
      assert (!(log_pending && (log_read_pos == sym_pos)) ||
          (u_rec.u_undo.u_ram.g_stored.ram_rdata_q == entry_code));
      l_entry_queued :
      assert ((!(log_queue[0] && (unwind_next == sym_pos)) ||
          (u_rec.u_undo.queue0_q == {entry_addr_q, entry_data_q})) &&
          (!(log_queue[1] && (unwind_pos_q - 4'd2 == sym_pos)) ||
          (u_rec.u_undo.queue1_q == {entry_addr_q, entry_data_q})));
    end
`endif
    if (rst_n && (PROOF == PROOF_RESTORE)) begin
      a_restore_word :
      assert (!(rb_restore_valid && (rb_restore_index == sym_word)) ||
          (rb_restore_code == expect_code_q));

      l_image : assert (buffer0_image_q == csr_image);
      l_buffer_target : assert ((!tgt_buffer_q && buffer0_image_q) || (csr_target == model_target));
      l_buffer_other : assert (!pend_q || (csr_other == model_other));
      l_verified_rd :
      assert ((rd_valid_q == {u_rec.vfy_rd_we_q, u_rec.late_rd_we_q}) &&
          (rd_kind_q == u_rec.vfy_trap_kind_q) && (rd_kind_d1_q == u_rec.late_trap_kind_q) &&
          (!rd_valid_q[1] || ((rd_q == u_rec.vfy_rd_q) &&
          (rd_data_q[RESTORE_DATA_W-1:0] == u_rec.vfy_rd_data_q[RESTORE_DATA_W-1:0]))) &&
          (!rd_valid_q[0] || ((rd_d1_q == u_rec.late_rd_q) &&
          (rd_data_d1_q[RESTORE_DATA_W-1:0] == u_rec.late_rd_data_q[RESTORE_DATA_W-1:0]))));
      l_shadow_ckpt :
      assert (!word_is_gpr || (shadow_reset[sym_reg] ?
          (gpr_ckpt_q[RESTORE_DATA_W-1:0] == {RESTORE_DATA_W{1'b0}}) :
          (sym_ckpt_view == gpr_ckpt_code)));
      l_shadow_live :
      assert (!word_is_gpr || (shadow_dirty[sym_reg] ? (sym_live_view == gpr_live_code) :
          (gpr_live_q[RESTORE_DATA_W-1:0] == gpr_ckpt_q[RESTORE_DATA_W-1:0])));
      l_read : assert (!read_sym || (read_code == {expect_check, expect_value}));
    end
  end

  // scenarios
  always @* begin
    if (rst_n) begin
      if ((PROOF == PROOF_COVER) && (LIMIT < CW_RB_LIMIT)) begin
        c_esc_limit : cover (flt_rb_limit);
      end
      if ((PROOF == PROOF_COVER) && (LIMIT == CW_RB_LIMIT)) begin
        c_full_unwind : cover (unwind_start && (head_q - tgt_undo_q == UNDO_DEPTH));
        c_fallback : cover (rb_start && pend_q);
        c_replay_hold : cover (replay_full);
        c_esc_undo : cover (flt_log_uncorr && cause_uncorr_q && undo_uncorr_q);
        c_esc_restore : cover (cause_uncorr_q && (restore_uncorr_main || restore_uncorr_check));
        c_esc_record : cover (cause_uncorr_q && record_uncorr);
        c_esc_record_mismatch : cover (cause_mismatch_q && gate_replay_mismatch);
        c_esc_commit_mismatch : cover (commit_mismatch_q && flt_escalated && flt_rb_mismatch);
        c_flush_forced :
        cover (rb_flush && (halted == FLUSH_HALTED + 1) && !idle_seen_q && !parked_seen_q);
      end
      if (PROOF == PROOF_COVER_DEEP) begin
        c_recovered : cover (flt_recovered);
        c_replayed_irq :
        cover (rb_replay_active && u_rec.u_replay.take_event &&
            (rb_replay_event_kind == CW_REPLAY_IRQ));
        c_replay_end : cover (replay_end && window_q);
        c_esc_window : cover (flt_rb_window);
        c_esc_replay : cover (cause_uncorr_q && replay_err_uncorr);
        c_esc_replay_mismatch : cover (cause_mismatch && replay_mismatch);
      end
    end
  end

endmodule
