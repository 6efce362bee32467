module cw_recovery_formal_chk (
    clk,
    rst_n,
    cfg_active,
    cfg_boot_addr,
    safe_state,
    cmp_alarm,
    cmp_mask,
    main_ret_valid,
    main_ret_step,
    main_ckpt_tap_valid,
    main_ckpt_tap_data,
    rb_halt,
    rb_flush,
    rb_replay_active,
    rb_restore_valid,
    rb_restore_index,
    rb_restore_code,
    rst_index,
    restore_uncorr_main,
    restore_uncorr_check,
    gate_replay_arm,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rec_double,
    gate_rsp_wait,
    undo_valid,
    undo_addr,
    undo_data,
    unwind_valid,
    unwind_addr,
    unwind_data,
    unwind_ready,
    flt_escalated,
    flt_rb_window,
    flt_rb_limit,
    flt_rb_mismatch,
    flt_log_uncorr,
    rb_start,
    vfy_valid,
    vfy_step,
    vfy_trap,
    vfy_rd,
    vfy_rd_we,
    vfy_rd_data,
    vfy_event,
    valid_pulse,
    valid_step,
    target_step,
    target_undo,
    target_newest,
    tap_write,
    tap_buffer,
    core_ckpt_req,
    unwind_start,
    unwind_done,
    unwind_to,
    restore_done,
    replay_start,
    replay_end,
    replay_horizon,
    replay_remain,
    replay_lost,
    undo_write,
    undo_head,
    undo_busy,
    undo_err_uncorr,
    replay_err_uncorr,
    replay_mismatch,
    esc_limit,
    rb_stop,
    rb_state,
    rb_mask,
    rb_stream_stop,
    rb_flushed,
    rb_delay,
    rb_count,
    rb_unwind_busy,
    rb_restore_busy,
    rb_word,
    rb_setup_first,
    rb_rec_armed,
    rb_rec_read,
    rb_horizon_live,
    ckpt_await,
    ckpt_await_age,
    ckpt_tap_step,
    ckpt_req_sent,
    ckpt_rollback,
    csr_image,
    undo_tail,
    undo_count,
    undo_target,
    replay_start_check,
    replay_horizon_last,
    replay_tail,
    replay_stored,
    replay_end_pos,
    target_replay_pos,
    cfg_triple,
    cmp_third_alarm,
    rb_tap_donor,
    donor_tap_data,
    donor_ret_valid,
    donor_ret_rd,
    donor_ret_rd_we,
    donor_ret_rd_data,
    vfy_late,
    fwd_active,
    fwd_drop,
    point_undo
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter UNDO_DEPTH = CW_UNDO_DEPTH;
  parameter UNDO_POS_W = CW_UNDO_POS_W;
  parameter REPLAY_POS_W = CW_REPLAY_POS_W;
  parameter LIMIT = CW_RB_LIMIT;
  parameter COUNT_W = CW_RB_COUNT_W;
  parameter RESTORE_WORDS = CW_ARCH_WORDS;
  parameter TRIPLE = 0;

  localparam UNDO_INDEX_W = UNDO_POS_W - 1;
  localparam TAP_STEP_WORD = CW_ARCH_STEP - CW_ARCH_MODE + 1;
  localparam [CW_STEP_W-1:0] STEP_ONE = 1;
  localparam [UNDO_POS_W-1:0] UNDO_ONE = 1;
  localparam [REPLAY_POS_W-1:0] REPLAY_ONE = 1;
  localparam [CW_ARCH_IDX_W:0] WORDS = RESTORE_WORDS;
  localparam [COUNT_W-1:0] COUNT_LIMIT = LIMIT;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_VALIDATE = 2'd3;
  localparam [CW_XLEN-1:0] RESET_MODE = {{(CW_XLEN - CW_MODE_PRIV_W) {1'b0}}, CW_PRIV_M};
  localparam [CW_XLEN-1:0] RESET_MSTATUS = 64'h0000_0002_0000_0000;
  localparam [CW_XLEN-1:0] RESET_DCSR = 64'h0000_0000_4000_0003;

  input wire clk;
  // disable iff reads the reset as a level
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  input wire cfg_active;
  /* verilator lint_on SYNCASYNCNET */
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire safe_state;
  input wire cmp_alarm;
  input wire cmp_mask;
  input wire main_ret_valid;
  input wire [CW_STEP_W-1:0] main_ret_step;
  input wire main_ckpt_tap_valid;
  input wire [CW_TAP_W-1:0] main_ckpt_tap_data;
  input wire rb_halt;
  input wire rb_flush;
  input wire rb_replay_active;
  input wire rb_restore_valid;
  input wire [CW_ARCH_IDX_W-1:0] rb_restore_index;
  input wire [CW_RESTORE_CODE_W-1:0] rb_restore_code;
  input wire [CW_ARCH_IDX_W-1:0] rst_index;
  input wire restore_uncorr_main;
  input wire restore_uncorr_check;
  input wire gate_replay_arm;
  input wire gate_replay_armed;
  input wire gate_replay_mismatch;
  input wire [CW_REC_WORDS-1:0] gate_rec_double;
  input wire gate_rsp_wait;
  input wire undo_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr;
  input wire [CW_TCM_DATA_W-1:0] undo_data;
  input wire unwind_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  input wire [CW_TCM_DATA_W-1:0] unwind_data;
  input wire unwind_ready;
  input wire flt_escalated;
  input wire flt_rb_window;
  input wire flt_rb_limit;
  input wire flt_rb_mismatch;
  input wire flt_log_uncorr;
  input wire rb_start;
  input wire vfy_valid;
  input wire [CW_STEP_W-1:0] vfy_step;
  input wire vfy_trap;
  input wire [CW_REG_IDX_W-1:0] vfy_rd;
  input wire vfy_rd_we;
  input wire [CW_XLEN-1:0] vfy_rd_data;
  input wire vfy_event;
  input wire valid_pulse;
  input wire [CW_STEP_W-1:0] valid_step;
  input wire [CW_STEP_W-1:0] target_step;
  input wire [UNDO_POS_W-1:0] target_undo;
  input wire target_newest;
  input wire tap_write;
  input wire tap_buffer;
  input wire core_ckpt_req;
  input wire unwind_start;
  input wire unwind_done;
  input wire [UNDO_POS_W-1:0] unwind_to;
  input wire restore_done;
  input wire replay_start;
  input wire replay_end;
  input wire [CW_STEP_W-1:0] replay_horizon;
  input wire [REPLAY_POS_W-1:0] replay_remain;
  input wire replay_lost;
  input wire undo_write;
  input wire [UNDO_POS_W-1:0] undo_head;
  input wire undo_busy;
  input wire undo_err_uncorr;
  input wire replay_err_uncorr;
  input wire replay_mismatch;
  input wire esc_limit;
  input wire rb_stop;
  input wire [2:0] rb_state;
  input wire rb_mask;
  input wire rb_stream_stop;
  input wire rb_flushed;
  input wire [2:0] rb_delay;
  input wire [COUNT_W-1:0] rb_count;
  input wire rb_unwind_busy;
  input wire rb_restore_busy;
  input wire [CW_ARCH_IDX_W-1:0] rb_word;
  input wire rb_setup_first;
  input wire rb_rec_armed;
  input wire rb_rec_read;
  input wire [CW_STEP_W-1:0] rb_horizon_live;
  input wire ckpt_await;
  input wire [1:0] ckpt_await_age;
  input wire [CW_STEP_W-1:0] ckpt_tap_step;
  input wire ckpt_req_sent;
  input wire ckpt_rollback;
  input wire csr_image;
  input wire [UNDO_POS_W-1:0] undo_tail;
  input wire [UNDO_POS_W-1:0] undo_count;
  input wire [UNDO_POS_W-1:0] undo_target;
  input wire replay_start_check;
  input wire [CW_STEP_W-1:0] replay_horizon_last;
  input wire [REPLAY_POS_W-1:0] replay_tail;
  input wire [REPLAY_POS_W-1:0] replay_stored;
  input wire [REPLAY_POS_W-1:0] replay_end_pos;
  input wire [REPLAY_POS_W-1:0] target_replay_pos;

  // forward recovery in triple-core mode
  input wire cfg_triple;
  input wire cmp_third_alarm;
  input wire rb_tap_donor;
  input wire [CW_TAP_W-1:0] donor_tap_data;
  input wire donor_ret_valid;
  input wire [CW_REG_IDX_W-1:0] donor_ret_rd;
  input wire donor_ret_rd_we;
  input wire [CW_XLEN-1:0] donor_ret_rd_data;
  input wire vfy_late;
  input wire fwd_active;
  input wire fwd_drop;
  input wire [UNDO_POS_W-1:0] point_undo;

  // A start on a third-core alarm masks the main/checker compare only from T+2, and the alarms of
  // T+1 and T+2 after any start belong to the forward decision. The donor's tap and event are
  // written to the other buffer and the shadow's current view; unless P reuses the newest
  // checkpoint, the restore reads them and P becomes the target when the restore is done. Its undo position is the undo log's and is
  // checked by the unit and top-level tests.
  wire chk_triple = (TRIPLE != 0) && cfg_triple && cfg_active;
  wire chk_third_start = chk_triple && rb_start && !cmp_alarm;
  wire [CW_STEP_W-1:0] chk_donor_step = donor_tap_data[TAP_STEP_WORD*CW_XLEN+:CW_XLEN];
  reg [1:0] chk_third_q;
  reg [1:0] chk_start_q;
  reg chk_point_q;
  reg [CW_STEP_W-1:0] chk_point_step_q;
  wire chk_point_copy;
  wire chk_point_validate = chk_triple && restore_done && fwd_active && chk_point_q;
  wire chk_point_horizon = chk_triple && restore_done && fwd_active;
  wire chk_forward_unwind = chk_triple && fwd_active && chk_point_q;

  // rollback phases seen from the ports
  reg chk_seq_q;
  reg chk_flushed_q;
  reg chk_unwind_started_q;
  reg chk_unwind_ended_q;
  reg chk_restore_ended_q;
  reg chk_replay_started_q;
  reg [CW_ARCH_IDX_W:0] chk_words_q;
  reg chk_window_q;
  reg chk_retired_q;
  reg chk_stopped_q;
  reg chk_safe_stop_q;
  reg chk_mask_q;
  reg chk_arm_q;
  reg chk_answer_q;
  reg chk_read_q;
  reg [COUNT_W-1:0] chk_halt_count_q;
  reg [CW_STEP_W-1:0] chk_horizon_live_q;
  reg [CW_STEP_W-1:0] chk_horizon_q;
  reg [REPLAY_POS_W-1:0] chk_events_q;
  reg [REPLAY_POS_W-1:0] chk_events_at_alarm_q;
  reg chk_at_horizon_q;
  reg [1:0] chk_flat_q;
  wire chk_resume = chk_seq_q && !rb_halt;
  wire chk_busy = chk_seq_q || chk_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seq_q <= 1'b0;
      chk_flushed_q <= 1'b0;
      chk_unwind_started_q <= 1'b0;
      chk_unwind_ended_q <= 1'b0;
      chk_restore_ended_q <= 1'b0;
      chk_replay_started_q <= 1'b0;
      chk_words_q <= '0;
      chk_window_q <= 1'b0;
      chk_retired_q <= 1'b0;
      chk_stopped_q <= 1'b0;
      chk_safe_stop_q <= 1'b0;
      chk_mask_q <= 1'b0;
      chk_arm_q <= 1'b0;
      chk_answer_q <= 1'b0;
      chk_read_q <= 1'b0;
      chk_at_horizon_q <= 1'b0;
      chk_flat_q <= 2'b00;
      chk_halt_count_q <= '0;
      chk_horizon_live_q <= '0;
      chk_horizon_q <= '0;
      chk_events_q <= '0;
      chk_events_at_alarm_q <= '0;
    end else begin
      chk_mask_q <= cmp_mask;
      chk_arm_q <= gate_replay_arm;
      chk_answer_q <= !main_ret_valid && (chk_answer_q || gate_replay_armed);
      chk_read_q <= gate_replay_arm || gate_replay_armed || (chk_answer_q && gate_rsp_wait);
      chk_at_horizon_q <= rb_replay_active && main_ret_valid && (main_ret_step + STEP_ONE == chk_horizon_q);
      chk_flat_q <= {chk_flat_q[0], replay_start && !rb_stop && (target_step >= chk_horizon_q)};
      if (rb_start) begin
        chk_seq_q <= 1'b1;
        chk_flushed_q <= 1'b0;
        chk_unwind_started_q <= 1'b0;
        chk_unwind_ended_q <= 1'b0;
        chk_restore_ended_q <= 1'b0;
        chk_replay_started_q <= 1'b0;
        chk_words_q <= '0;
        chk_halt_count_q <= '0;
        chk_horizon_q <= chk_horizon_live_q;
        chk_events_at_alarm_q <= chk_events_q;
      end else if (chk_resume) begin
        chk_seq_q <= 1'b0;
        chk_window_q <= 1'b1;
        chk_retired_q <= 1'b0;
      end else begin
        if (chk_seq_q && (chk_halt_count_q != {COUNT_W{1'b1}})) begin
          chk_halt_count_q <= chk_halt_count_q + 1'b1;
        end
        chk_flushed_q <= chk_flushed_q || rb_flush;
        chk_unwind_started_q <= chk_unwind_started_q || unwind_start;
        chk_unwind_ended_q <= chk_unwind_ended_q || unwind_done;
        chk_restore_ended_q <= chk_restore_ended_q || restore_done;
        chk_replay_started_q <= chk_replay_started_q || replay_start;
        if (rb_restore_valid) begin
          chk_words_q <= chk_words_q + 1'b1;
        end

        // a failed signature check unwinds and restores again, to the target
        if (chk_triple && fwd_drop) begin
          chk_unwind_started_q <= 1'b0;
          chk_unwind_ended_q <= 1'b0;
          chk_words_q <= '0;
        end
      end
      if (chk_window_q && main_ret_valid) begin
        chk_retired_q <= 1'b1;
      end
      if (chk_window_q && chk_retired_q && valid_pulse && (valid_step >= chk_horizon_q)) begin
        chk_window_q <= 1'b0;
      end
      chk_stopped_q   <= chk_stopped_q || flt_escalated;
      chk_safe_stop_q <= chk_safe_stop_q || (safe_state && (chk_busy || rb_start));
      if (vfy_valid) begin
        chk_horizon_live_q <= vfy_step + STEP_ONE;
      end
      if (chk_point_horizon) begin
        chk_horizon_q <= chk_point_step_q;
      end
      if (valid_pulse) begin
        chk_events_q <= '0;
      end else if (vfy_event) begin
        chk_events_q <= chk_events_q + REPLAY_ONE;
      end
    end
  end

  // forward recovery phases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_third_q <= 2'b00;
      chk_start_q <= 2'b00;
      chk_point_q <= 1'b0;
      chk_point_step_q <= '0;
    end else begin
      chk_third_q <= {chk_third_q[0], chk_third_start};
      chk_start_q <= {chk_start_q[0], chk_triple && rb_start};
      if (chk_point_copy) begin
        chk_point_q <= 1'b1;
      end else if ((restore_done && fwd_active) || fwd_drop) begin
        chk_point_q <= 1'b0;
      end
      if (chk_triple && rb_tap_donor) begin
        chk_point_step_q <= chk_donor_step;
      end
    end
  end

  // checkpoint model
  reg chk_req_out_q;
  reg chk_pend_q;
  reg [AGE_W-1:0] chk_pend_age_q;
  reg [CW_STEP_W-1:0] chk_pend_step_q;
  reg [UNDO_POS_W-1:0] chk_pend_undo_q;
  reg [CW_STEP_W-1:0] chk_tgt_step_q;
  reg [UNDO_POS_W-1:0] chk_tgt_undo_q;
  reg chk_tgt_buffer_q;
  reg [UNDO_POS_W-1:0] chk_head_q;
  wire [UNDO_POS_W-1:0] chk_head = chk_head_q + {{(UNDO_POS_W - 1) {1'b0}}, undo_valid && cfg_active};
  wire [CW_STEP_W-1:0] chk_tap_step = main_ckpt_tap_data[TAP_STEP_WORD*CW_XLEN+:CW_XLEN];
  wire chk_tap_taken = main_ckpt_tap_valid && chk_req_out_q && !rb_start;
  wire chk_tap_new = chk_tap_taken && (chk_tap_step != chk_tgt_step_q) && !cmp_alarm;
  wire chk_validate = chk_pend_q && (chk_pend_age_q == AGE_VALIDATE) && !cmp_alarm && !rb_start;
  wire [UNDO_POS_W-1:0] chk_unwind_to = chk_forward_unwind ? point_undo : chk_tgt_undo_q;

  // a donor tap at a step other than the target's is copied, and a reused target is not
  assign chk_point_copy = chk_triple && rb_tap_donor && (chk_donor_step != chk_tgt_step_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_req_out_q <= 1'b0;
      chk_pend_q <= 1'b0;
      chk_pend_age_q <= '0;
      chk_pend_step_q <= '0;
      chk_pend_undo_q <= '0;
      chk_tgt_step_q <= '0;
      chk_tgt_undo_q <= '0;
      chk_tgt_buffer_q <= 1'b0;
      chk_head_q <= '0;
    end else begin
      if (main_ckpt_tap_valid || rb_start) begin
        chk_req_out_q <= 1'b0;
      end else if (core_ckpt_req) begin
        chk_req_out_q <= 1'b1;
      end
      if (rb_start) begin
        chk_pend_q <= 1'b0;
      end else if (chk_tap_new) begin
        chk_pend_q <= 1'b1;
        chk_pend_age_q <= '0;
        chk_pend_step_q <= chk_tap_step;
        chk_pend_undo_q <= chk_head;
      end else if (chk_pend_q) begin
        chk_pend_q <= !cmp_alarm && (chk_pend_age_q != AGE_VALIDATE);
        chk_pend_age_q <= chk_pend_age_q + 1'b1;
      end
      if (chk_validate) begin
        chk_tgt_step_q   <= chk_pend_step_q;
        chk_tgt_undo_q   <= chk_pend_undo_q;
        chk_tgt_buffer_q <= !chk_tgt_buffer_q;
      end else if (chk_point_validate) begin
        chk_tgt_step_q   <= chk_point_step_q;
        chk_tgt_undo_q   <= point_undo;
        chk_tgt_buffer_q <= !chk_tgt_buffer_q;
      end
      chk_head_q <= (unwind_start && !rb_stop) ? chk_unwind_to : chk_head;
    end
  end

  // undo entries by position, and the unwind walk
  reg [CW_TCM_WORD_ADDR_W-1:0] chk_entry_addr[0:UNDO_DEPTH-1];
  reg [CW_TCM_DATA_W-1:0] chk_entry_data[0:UNDO_DEPTH-1];
  reg chk_unwinding_q;
  reg [UNDO_POS_W-1:0] chk_unwind_pos_q;
  reg [UNDO_POS_W-1:0] chk_unwind_end_q;
  wire chk_unwind_write = unwind_valid && unwind_ready;
  wire [UNDO_POS_W-1:0] chk_unwind_next = chk_unwind_pos_q - UNDO_ONE;
  wire [UNDO_INDEX_W-1:0] chk_unwind_index = chk_unwind_next[UNDO_INDEX_W-1:0];

  always @(posedge clk) begin
    if (undo_valid && cfg_active) begin
      chk_entry_addr[chk_head_q[UNDO_INDEX_W-1:0]] <= undo_addr;
      chk_entry_data[chk_head_q[UNDO_INDEX_W-1:0]] <= undo_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_unwinding_q  <= 1'b0;
      chk_unwind_pos_q <= '0;
      chk_unwind_end_q <= '0;
    end else if (unwind_start && !rb_stop) begin
      chk_unwinding_q  <= 1'b1;
      chk_unwind_pos_q <= chk_head_q;
      chk_unwind_end_q <= chk_unwind_to;
    end else begin
      if (chk_unwind_write) begin
        chk_unwind_pos_q <= chk_unwind_next;
      end
      if (unwind_done) begin
        chk_unwinding_q <= 1'b0;
      end
    end
  end

  // restore words: both buffers, and the checkpoint and current views of every register
  reg [CW_XLEN-1:0] chk_buffer[0:1][0:CW_TAP_WORDS-1];
  reg chk_image_q;
  reg [CW_XLEN-1:0] chk_gpr_ckpt[1:31];
  reg [CW_XLEN-1:0] chk_gpr_live[1:31];
  reg [CW_RESTORE_CODE_W-1:0] chk_expect_code_q;
  reg [CW_XLEN-1:0] chk_expect_value;
  wire [CW_TCM_CHECK_W-1:0] chk_expect_check;
  wire chk_gpr_write = (vfy_valid || (chk_triple && vfy_late)) && vfy_rd_we && !vfy_trap &&
      (vfy_rd != 5'd0);
  wire chk_donor_tap = chk_triple && rb_tap_donor;
  wire chk_donor_write = chk_donor_tap && donor_ret_valid && donor_ret_rd_we && (donor_ret_rd != 5'd0);
  wire chk_tap_write = main_ckpt_tap_valid && !chk_pend_q && !chk_point_q && !chk_donor_tap;
  wire chk_read_buffer = chk_tgt_buffer_q ^ chk_point_q;
  integer chk_word;

  // a recovery point awaiting validation is read from the other buffer and the current view
  always @(*) begin
    if ((rst_index >= CW_ARCH_GPR_FIRST) && (rst_index <= CW_ARCH_GPR_LAST)) begin
      chk_expect_value = chk_point_q ? chk_gpr_live[rst_index[CW_REG_IDX_W-1:0]] :
          chk_gpr_ckpt[rst_index[CW_REG_IDX_W-1:0]];
    end else if (chk_image_q && !chk_read_buffer) begin
      case (rst_index)
        CW_ARCH_PC: chk_expect_value = {{(CW_XLEN - CW_ADDR_W) {1'b0}}, cfg_boot_addr};
        CW_ARCH_MODE: chk_expect_value = RESET_MODE;
        CW_ARCH_MSTATUS: chk_expect_value = RESET_MSTATUS;
        CW_ARCH_DCSR: chk_expect_value = RESET_DCSR;
        default: chk_expect_value = '0;
      endcase
    end else if (rst_index == CW_ARCH_PC) begin
      chk_expect_value = chk_buffer[chk_read_buffer][0];
    end else begin
      chk_expect_value = chk_buffer[chk_read_buffer][rst_index-CW_ARCH_MODE+1];
    end
  end

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_chk_enc (
      .enc_data (chk_expect_value),
      .enc_addr (rst_index),
      .enc_check(chk_expect_check)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_image_q <= 1'b1;
      for (chk_word = 1; chk_word < 32; chk_word = chk_word + 1) begin
        chk_gpr_ckpt[chk_word] <= '0;
        chk_gpr_live[chk_word] <= '0;
      end
    end else begin
      if ((chk_tap_write || chk_donor_tap) && chk_tgt_buffer_q) begin
        chk_image_q <= 1'b0;
      end
      for (chk_word = 1; chk_word < 32; chk_word = chk_word + 1) begin
        if (restore_done && !chk_point_validate) begin
          chk_gpr_live[chk_word] <= chk_gpr_ckpt[chk_word];
        end else if (chk_donor_write && (donor_ret_rd == chk_word[CW_REG_IDX_W-1:0])) begin
          chk_gpr_live[chk_word] <= donor_ret_rd_data;
        end else if (chk_gpr_write && (vfy_rd == chk_word[CW_REG_IDX_W-1:0])) begin
          chk_gpr_live[chk_word] <= vfy_rd_data;
        end
        if (chk_validate) begin
          chk_gpr_ckpt[chk_word] <= (chk_gpr_write && (vfy_rd == chk_word[CW_REG_IDX_W-1:0])) ? vfy_rd_data :
              chk_gpr_live[chk_word];
        end else if (chk_point_validate) begin
          chk_gpr_ckpt[chk_word] <= chk_gpr_live[chk_word];
        end
      end
    end
  end

  always @(posedge clk) begin
    chk_expect_code_q <= {chk_expect_check, chk_expect_value};
    if (chk_donor_tap) begin
      for (chk_word = 0; chk_word < CW_TAP_WORDS; chk_word = chk_word + 1) begin
        chk_buffer[!chk_tgt_buffer_q][chk_word] <= donor_tap_data[chk_word*CW_XLEN+:CW_XLEN];
      end
    end else if (chk_tap_write) begin
      for (chk_word = 0; chk_word < CW_TAP_WORDS; chk_word = chk_word + 1) begin
        chk_buffer[!chk_tgt_buffer_q][chk_word] <= main_ckpt_tap_data[chk_word*CW_XLEN+:CW_XLEN];
      end
    end
  end

  // escalation causes, each in a cycle of a rollback that has not stopped
  wire chk_live = chk_busy && !chk_stopped_q && !chk_safe_stop_q && !flt_escalated;
  // the gate flags a record word in the cycle after its read, and the arm of a record that it
  // leaves unarmed reads the request word alone
  wire chk_record_uncorr = chk_read_q && (gate_rec_double[CW_REC_REQ] ||
      ((gate_replay_armed || !chk_arm_q) && (|gate_rec_double)));
  wire chk_cause_window = chk_live && cmp_alarm && !chk_mask_q && !(|chk_third_q);
  wire chk_cause_third = chk_live && chk_triple && cmp_third_alarm && !(|chk_start_q);
  wire chk_cause_uncorr = chk_live && (undo_err_uncorr || replay_err_uncorr ||
      restore_uncorr_main || restore_uncorr_check || chk_record_uncorr);
  wire chk_cause_mismatch = chk_live && (replay_mismatch ||
      (gate_replay_mismatch && !chk_record_uncorr) || (main_ret_valid && gate_replay_armed));
  wire chk_cause_any = chk_cause_window || chk_cause_third || chk_cause_uncorr ||
      chk_cause_mismatch || esc_limit;

  // halt, mask and the order of the steps
  a_start_on_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_start |-> rb_halt && (cmp_alarm ? cmp_mask : (chk_triple && cmp_third_alarm)));
  a_alarm_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      cmp_alarm && !chk_busy && !safe_state && !chk_stopped_q && !chk_safe_stop_q && !flt_escalated |->
      rb_start);
  a_halt_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_halt |-> cmp_mask || chk_third_start || chk_third_q[0]);
  a_halt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_seq_q && !(chk_unwind_ended_q && chk_restore_ended_q && chk_replay_started_q) |-> rb_halt);
  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n) rb_flush |-> chk_seq_q && !chk_flushed_q);
  a_unwind_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwind_start |-> chk_seq_q && chk_flushed_q && !chk_unwind_started_q);
  a_restore_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rb_restore_valid |-> chk_seq_q && chk_flushed_q);
  a_restore_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_restore_valid |-> {1'b0, rb_restore_index} == chk_words_q);
  a_restore_all :
  assert property (@(posedge clk) disable iff (!rst_n) restore_done |-> chk_words_q == WORDS);
  a_replay_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_start |-> chk_restore_ended_q && chk_unwind_ended_q);
  a_unwind_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwind_done |-> chk_unwind_started_q && !chk_unwind_ended_q);

  // target selection
  a_validate :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      valid_pulse == (chk_validate || chk_point_validate));
  a_target_step :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) target_step == chk_tgt_step_q);
  a_target_undo :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) target_undo == chk_tgt_undo_q);
  a_target_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) target_newest == chk_tgt_buffer_q);
  a_tap_other_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      tap_write |-> tap_buffer != chk_tgt_buffer_q);
  a_unwind_to_target :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_start |-> unwind_to == chk_unwind_to);

  // replay from the target to the horizon
  a_horizon :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_seq_q |-> replay_horizon == (chk_point_horizon ? chk_point_step_q : chk_horizon_q));
  a_replay_from :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_seq_q && chk_replay_started_q && rb_replay_active |-> replay_remain == chk_events_at_alarm_q);
  a_replay_end_at_horizon :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |-> chk_at_horizon_q || chk_flat_q[1]);
  a_replay_before_horizon :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_replay_active && main_ret_valid |-> main_ret_step < chk_horizon_q);
  a_replay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rb_replay_active |-> chk_window_q || chk_seq_q);

  // unwind writes; an uncorrectable entry is dropped and reported in the cycle it would have been
  // presented, which the formal bench assumes away
  a_unwind_only :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_valid |-> chk_unwinding_q);
  a_unwind_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_unwind_write |-> chk_unwind_pos_q != chk_unwind_end_q);
  a_unwind_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_unwind_write |-> unwind_addr == chk_entry_addr[chk_unwind_index] &&
      unwind_data == chk_entry_data[chk_unwind_index]);
  a_unwind_all :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_done |-> chk_unwind_pos_q == chk_unwind_end_q);
  a_unwind_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_unwinding_q && chk_unwind_write && (chk_unwind_next != chk_unwind_end_q) |=>
      unwind_valid || flt_escalated || chk_stopped_q || chk_safe_stop_q || undo_err_uncorr);

  // restore data
  a_restore_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_restore_valid |-> rb_restore_code == chk_expect_code_q);

  // escalation
  a_window_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_cause_window || chk_cause_third |=> flt_escalated && flt_rb_window);
  a_uncorr_bit :
  assert property (@(posedge clk) disable iff (!rst_n) chk_cause_uncorr |=> flt_escalated && flt_log_uncorr);
  a_mismatch_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_cause_mismatch |=> flt_escalated && flt_rb_mismatch);
  a_escalation_cause :
  assert property (@(posedge clk) disable iff (!rst_n) flt_escalated || flt_rb_limit |-> $past(
      chk_cause_any
  ));
  a_stopped_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_stopped_q |-> rb_halt && cmp_mask && !rb_restore_valid && !replay_start &&
      !rb_flush);

  // progress and the logs
  a_halt_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_seq_q && !chk_stopped_q && !chk_safe_stop_q && !flt_escalated |-> chk_halt_count_q <= COUNT_LIMIT);
  a_undo_taken :
  assert property (@(posedge clk) disable iff (!rst_n) undo_valid && cfg_active |-> undo_write);
  a_undo_head :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) !undo_busy |-> undo_head == chk_head_q);
  a_replay_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_lost);


  // after an escalation only a write already presented may complete, and replay stays stopped
  reg chk_unwind_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_unwind_held_q <= 1'b0;
    end else begin
      chk_unwind_held_q <= unwind_valid && !unwind_ready;
    end
  end

  wire chk_escalated = flt_escalated || chk_stopped_q || chk_safe_stop_q;

  a_unwind_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_escalated && unwind_valid |-> chk_unwind_held_q);
  a_replay_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) chk_escalated |-> !rb_replay_active);

  // induction lemmas of the formal bench
  localparam [2:0] RB_IDLE = 3'd0;
  localparam [2:0] RB_HALT = 3'd1;
  localparam [2:0] RB_RESTORE = 3'd2;
  localparam [2:0] RB_SETUP = 3'd3;
  localparam [2:0] RB_RESUME = 3'd4;
  localparam [2:0] RB_WINDOW = 3'd5;
  localparam [2:0] RB_STOP = 3'd6;
  wire chk_halted_state = (rb_state == RB_HALT) || (rb_state == RB_RESTORE) ||
      (rb_state == RB_SETUP) || (rb_state == RB_STOP);
  wire chk_stopping_state = (rb_state == RB_HALT) || (rb_state == RB_RESTORE) ||
      (rb_state == RB_STOP);
  wire chk_drain_seen = (rb_delay <= 3'd4) && ((rb_delay != 3'd4) || rb_flush) &&
      ((rb_delay > 3'd3) || chk_flushed_q);

  l_phase_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (rb_state <= RB_STOP) && ((rb_state != RB_IDLE) || (!chk_seq_q && !chk_window_q)));
  l_phase_halted :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (rb_state == RB_HALT) || (rb_state == RB_RESTORE) || (rb_state == RB_SETUP) |->
      chk_seq_q && !chk_window_q);
  l_phase_flushed :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      chk_seq_q && ((rb_state == RB_RESTORE) || (rb_state == RB_SETUP) || (rb_state == RB_RESUME))
      |-> chk_flushed_q);
  l_phase_resume :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      rb_state == RB_RESUME |-> (chk_seq_q != chk_window_q) && !(chk_window_q && chk_retired_q));
  l_phase_window :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      rb_state == RB_WINDOW |-> chk_window_q && !chk_seq_q && chk_retired_q);
  l_phase_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (rb_state == RB_STOP) == (chk_stopped_q || chk_safe_stop_q || flt_escalated));
  l_phase_count :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      chk_seq_q && (rb_state != RB_STOP) |-> (chk_halt_count_q == rb_count) &&
      (rb_count <= COUNT_LIMIT));
  l_horizon :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (chk_horizon_live_q == rb_horizon_live) &&
      ((chk_point_horizon ? chk_point_step_q : chk_horizon_q) == replay_horizon));
  l_stream_open :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (rb_mask == (chk_halted_state && !chk_third_q[0])) &&
      (rb_stream_stop == chk_stopping_state));
  l_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      rb_flush |-> chk_seq_q && !chk_flushed_q && rb_flushed &&
      ((rb_state == RB_STOP) || ((rb_state == RB_HALT) && (rb_delay == 3'd4))));
  l_flush_seen :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (rb_state == RB_HALT) |-> (rb_flushed || !chk_flushed_q) && (!rb_flushed ||
      chk_drain_seen));
  l_restore_count :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (rb_state == RB_RESTORE) || rb_restore_valid |-> (rb_state == RB_RESTORE) &&
      ({1'b0, rb_word} == chk_words_q + rb_restore_valid) &&
      (!rb_restore_valid || (rb_restore_index + 1'b1 == rb_word)) && (chk_words_q <= WORDS) &&
      (rb_restore_busy == (chk_words_q + rb_restore_valid < WORDS)));
  l_halt_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      ((rb_state != RB_HALT) || (!chk_unwind_started_q && !chk_unwind_ended_q &&
      !chk_restore_ended_q && (chk_words_q == '0))) && (!unwind_start || (rb_state == RB_RESTORE)));
  l_restore_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      ((rb_state != RB_RESTORE) || ((chk_unwind_started_q || unwind_start) &&
      !chk_restore_ended_q && (rb_unwind_busy != chk_unwind_ended_q))) &&
      ((rb_state == RB_RESTORE) || !rb_unwind_busy));
  l_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      rb_state == RB_SETUP |-> (rb_setup_first ? (!chk_replay_started_q && !replay_start) :
      (replay_start || chk_replay_started_q)));
  l_started :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      ((rb_state != RB_HALT) && (rb_state != RB_RESTORE) || !chk_replay_started_q) &&
      ((rb_state != RB_RESUME) && (rb_state != RB_WINDOW) || chk_replay_started_q));
  l_setup_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      chk_seq_q && ((rb_state == RB_SETUP) || (rb_state == RB_RESUME)) |->
      chk_unwind_ended_q && (chk_restore_ended_q || restore_done));
  l_unwind_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      undo_busy || unwind_done |-> chk_seq_q && chk_unwind_started_q && !chk_unwind_ended_q);
  l_unwind_state :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      undo_busy || unwind_start |-> (rb_state == RB_RESTORE) || (rb_state == RB_STOP));
  l_await :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (chk_pend_q == ckpt_await) && (!chk_pend_q || ((chk_pend_age_q == ckpt_await_age) &&
      (chk_pend_step_q == ckpt_tap_step))));
  l_request :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (chk_req_out_q == ckpt_req_sent) && !(chk_pend_q && chk_req_out_q));
  l_unflushed :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      chk_seq_q && !chk_flushed_q |-> ckpt_rollback);
  l_rollback_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      ckpt_rollback |-> !ckpt_req_sent && !chk_pend_q);
  l_image :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) chk_image_q == csr_image);
  l_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (undo_tail == chk_tgt_undo_q) && (undo_count == undo_head - undo_tail));
  l_unwind_target :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      undo_busy |-> (undo_target == chk_unwind_end_q) && (chk_head_q == chk_unwind_end_q));
  l_stored :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (replay_tail == target_replay_pos) && (replay_stored == replay_end_pos - replay_tail));
  l_replay_horizon :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      (replay_start_check == chk_flat_q[0]) &&
      (!rb_replay_active || (replay_horizon_last + STEP_ONE == chk_horizon_q)));
  l_replay_start :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      replay_start |-> chk_seq_q && ((rb_state == RB_SETUP) || (rb_state == RB_STOP)));
  l_replay_flushed :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      rb_replay_active && chk_seq_q |-> chk_flushed_q);
  l_arm :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) chk_arm_q == rb_rec_armed);
  l_record_read :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active) chk_read_q == rb_rec_read);
  l_stop_restore :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_active)
      rb_state == RB_STOP |-> !rb_restore_busy);

endmodule

bind cw_recovery cw_recovery_formal_chk #(
    .UNDO_DEPTH   (UNDO_DEPTH),
    .UNDO_POS_W   (UNDO_POS_W),
    .REPLAY_POS_W (REPLAY_POS_W),
    .LIMIT        (RB_LIMIT),
    .COUNT_W      (RB_COUNT_W),
    .RESTORE_WORDS(RESTORE_WORDS),
    .TRIPLE       (TRIPLE)
) u_recovery_formal_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_active          (cfg_active),
    .cfg_boot_addr       (cfg_boot_addr),
    .safe_state          (safe_state),
    .cmp_alarm           (cmp_alarm),
    .cmp_mask            (cmp_mask),
    .main_ret_valid      (main_ret_valid),
    .main_ret_step       (main_ret_step),
    .main_ckpt_tap_valid (main_ckpt_tap_valid),
    .main_ckpt_tap_data  (main_ckpt_tap_data),
    .rb_halt             (rb_halt),
    .rb_flush            (rb_flush),
    .rb_replay_active    (rb_replay_active),
    .rb_restore_valid    (rb_restore_valid),
    .rb_restore_index    (rb_restore_index),
    .rb_restore_code     (rb_restore_code),
    .rst_index           (rst_index),
    .restore_uncorr_main (restore_uncorr_main),
    .restore_uncorr_check(restore_uncorr_check),
    .gate_replay_arm     (gate_replay_arm),
    .gate_replay_armed   (gate_replay_armed),
    .gate_replay_mismatch(gate_replay_mismatch),
    .gate_rec_double     (gate_rec_double),
    .gate_rsp_wait       (gate_rsp_wait),
    .undo_valid          (undo_valid),
    .undo_addr           (undo_addr),
    .undo_data           (undo_data),
    .unwind_valid        (unwind_valid),
    .unwind_addr         (unwind_addr),
    .unwind_data         (unwind_data),
    .unwind_ready        (unwind_ready),
    .flt_escalated       (flt_escalated),
    .flt_rb_window       (flt_rb_window),
    .flt_rb_limit        (flt_rb_limit),
    .flt_rb_mismatch     (flt_rb_mismatch),
    .flt_log_uncorr      (flt_log_uncorr),
    .rb_start            (rb_start),
    .vfy_valid           (vfy_valid),
    .vfy_step            (vfy_step_q),
    .vfy_trap            (vfy_trap),
    .vfy_rd              (vfy_rd_q),
    .vfy_rd_we           (vfy_rd_we_q),
    .vfy_rd_data         (vfy_rd_data_q),
    .vfy_event           (u_replay.vfy_event),
    .valid_pulse         (valid_pulse),
    .valid_step          (valid_step),
    .target_step         (target_step),
    .target_undo         (target_undo),
    .target_newest       (u_ckpt.newest_q),
    .tap_write           (u_ckpt.tap_write),
    .tap_buffer          (u_ckpt.tap_buffer),
    .core_ckpt_req       (rb_ckpt_req),
    .unwind_start        (unwind_start),
    .unwind_done         (unwind_done),
    .unwind_to           (unwind_to),
    .restore_done        (restore_done),
    .replay_start        (replay_start),
    .replay_end          (replay_end),
    .replay_horizon      (replay_horizon),
    .replay_remain       (u_replay.remain_q),
    .replay_lost         (u_replay.lost),
    .undo_write          (u_undo.app_write),
    .undo_head           (u_undo.head_q),
    .undo_busy           (u_undo.busy_q),
    .undo_err_uncorr     (undo_err_uncorr),
    .replay_err_uncorr   (replay_err_uncorr),
    .replay_mismatch     (replay_mismatch),
    .esc_limit           (u_rb_ctl.esc_limit),
    .rb_stop             (rb_stop),
    .rb_state            (u_rb_ctl.rb_state_q),
    .rb_mask             (u_rb_ctl.mask_q),
    .rb_stream_stop      (u_rb_ctl.stop_q),
    .rb_flushed          (u_rb_ctl.flushed_q),
    .rb_delay            (u_rb_ctl.delay_q),
    .rb_count            (u_rb_ctl.count_q),
    .rb_unwind_busy      (u_rb_ctl.unwind_busy_q),
    .rb_restore_busy     (u_rb_ctl.restore_busy_q),
    .rb_word             (u_rb_ctl.word_q),
    .rb_setup_first      (u_rb_ctl.setup_first_q),
    .rb_rec_armed        (u_rb_ctl.rec_armed_q),
    .rb_rec_read         (u_rb_ctl.rec_read_q),
    .rb_horizon_live     (u_rb_ctl.horizon_live_q),
    .ckpt_await          (u_ckpt.await_q),
    .ckpt_await_age      (u_ckpt.await_age_q),
    .ckpt_tap_step       (u_ckpt.tap_step_q),
    .ckpt_req_sent       (u_ckpt.req_sent_q),
    .ckpt_rollback       (u_ckpt.rb_active_q),
    .csr_image           (u_ckpt.u_csr.reset_image_q),
    .undo_tail           (u_undo.tail_q),
    .undo_count          (u_undo.count_q),
    .undo_target         (u_undo.target_q),
    .replay_start_check  (u_replay.start_check_q),
    .replay_horizon_last (u_replay.horizon_last_q),
    .replay_tail         (u_replay.tail_q),
    .replay_stored       (u_replay.stored_q),
    .replay_end_pos      (u_replay.end_q),
    .target_replay_pos   (target_replay),
    .cfg_triple          (cfg_triple),
    .cmp_third_alarm     (cmp_third_alarm),
    .rb_tap_donor        (rb_tap_donor),
    .donor_tap_data      (donor_tap_data),
    .donor_ret_valid     (donor_ret_valid),
    .donor_ret_rd        (donor_ret_rd),
    .donor_ret_rd_we     (donor_ret_rd_we),
    .donor_ret_rd_data   (donor_ret_rd_data),
    .vfy_late            (vfy_late),
    .fwd_active          (u_rb_ctl.fwd_q),
    .fwd_drop            (fwd_drop),
    .point_undo          (u_ckpt.point_undo)
);
