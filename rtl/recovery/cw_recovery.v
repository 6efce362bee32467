module cw_recovery (
    clk,
    rst_n,
    por_rst_n,
    func_quiesce,
    cfg_split,
    cfg_ckpt_interval,
    safe_state,
    cmp_alarm,
    cmp_mask,
    main_ret_valid,
    main_ret_step,
    main_ret_input_read,
    main_ret_trap_kind,
    main_ret_trap_cause,
    main_stat_idle,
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
    gate_replay_arm,
    gate_replay_tag,
    gate_replay_armed,
    gate_replay_wait,
    gate_replay_mismatch,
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
    flt_rb_interrupted
);

  // shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REG_DATA_W = 32;

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;
  input wire func_quiesce;

  // configuration
  input wire cfg_split;
  input wire [REG_DATA_W-1:0] cfg_ckpt_interval;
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
  output wire gate_replay_arm;
  output wire [CW_CKPT_TAG_W-1:0] gate_replay_tag;
  input wire gate_replay_armed;
  input wire gate_replay_wait;
  input wire gate_replay_mismatch;
  input wire gate_rec_valid;
  input wire [CW_CKPT_TAG_W-1:0] gate_rec_tag;
  input wire gate_rec_single;
  input wire gate_rec_double;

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

  // placeholder until the recovery units land: no checkpoints, the gate commits at its compare
  reg [2:0] gate_ckpt_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_ckpt_delay_q <= 3'b000;
    end else begin
      gate_ckpt_delay_q <= {gate_ckpt_delay_q[1:0], gate_ckpt_req};
    end
  end

  assign cmp_mask = 1'b0;
  assign rb_halt = 1'b0;
  assign rb_flush = 1'b0;
  assign rb_ckpt_req = 1'b0;
  assign rb_input_hold = 1'b0;
  assign rb_irq_holdoff = 1'b0;
  assign rb_replay_active = 1'b0;
  assign rb_replay_event_valid = 1'b0;
  assign rb_replay_event_step = {CW_STEP_W{1'b0}};
  assign rb_replay_event_kind = CW_REPLAY_IRQ;
  assign rb_replay_event_cause = {CW_CAUSE_W{1'b0}};
  assign rb_replay_read_valid = 1'b0;
  assign rb_replay_read_value = {CW_XLEN{1'b0}};
  assign rb_restore_valid = 1'b0;
  assign rb_restore_index = CW_ARCH_PC;
  assign rb_restore_code = {CW_RESTORE_CODE_W{1'b0}};
  assign gate_ckpt_done = gate_ckpt_delay_q[2];
  assign gate_ckpt_tag = {CW_CKPT_TAG_W{1'b0}};
  assign gate_replay_arm = 1'b0;
  assign gate_replay_tag = {CW_CKPT_TAG_W{1'b0}};
  assign undo_ready = 1'b1;
  assign unwind_valid = 1'b0;
  assign unwind_addr = {CW_TCM_WORD_ADDR_W{1'b0}};
  assign unwind_data = {CW_TCM_DATA_W{1'b0}};
  assign stat_rollback = 1'b0;
  assign stat_replay = 1'b0;
  assign stat_ckpt_valid = 1'b0;
  assign stat_ckpt_hold = 1'b0;
  assign stat_recovery_valid = 1'b0;
  assign stat_recovery_cycles = {REG_DATA_W{1'b0}};
  assign flt_log_corr = 1'b0;
  assign flt_log_uncorr = 1'b0;
  assign flt_recovered = 1'b0;
  assign flt_escalated = 1'b0;
  assign flt_rb_window = 1'b0;
  assign flt_rb_limit = 1'b0;
  assign flt_rb_mismatch = 1'b0;
  assign flt_rb_interrupted = 1'b0;

  wire unused_inputs = &{
    1'b0,
    por_rst_n,
    func_quiesce,
    cfg_split,
    cfg_ckpt_interval,
    safe_state,
    cmp_alarm,
    main_ret_valid,
    main_ret_step,
    main_ret_input_read,
    main_ret_trap_kind,
    main_ret_trap_cause,
    main_stat_idle,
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
    restore_uncorr_main,
    restore_uncorr_check,
    gate_replay_armed,
    gate_replay_wait,
    gate_replay_mismatch,
    gate_rec_valid,
    gate_rec_tag,
    gate_rec_single,
    gate_rec_double,
    undo_valid,
    undo_addr,
    undo_data,
    unwind_ready
  };

endmodule
