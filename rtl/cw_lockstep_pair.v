module cw_lockstep_pair (
    clk,
    rst_n,
    irq_ext,
    irq_timer,
    irq_soft,
    debug_req,
    mtime,
    cfg_boot_addr,
    cfg_debug_addr,
    cfg_selftest_period,
    ctl_halt,
    rb_flush,
    rb_input_hold,
    rb_irq_holdoff,
    rb_ckpt_req,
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
    main_imem_req_valid,
    main_imem_req_addr,
    main_imem_req_ready,
    main_imem_rsp_valid,
    main_imem_rsp_data,
    main_imem_rsp_err,
    main_dmem_req_valid,
    main_dmem_req_addr,
    main_dmem_req_size,
    main_dmem_req_write,
    main_dmem_req_amo,
    main_dmem_req_wdata,
    main_dmem_req_ready,
    main_dmem_rsp_valid,
    main_dmem_rsp_rdata,
    main_dmem_rsp_err,
    main_dev_req_valid,
    main_dev_req_addr,
    main_dev_req_size,
    main_dev_req_write,
    main_dev_req_wdata,
    main_dev_req_priv,
    main_dev_rsp_valid,
    main_dev_rsp_rdata,
    main_dev_rsp_err,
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
    cmp_mask,
    cmp_alarm,
    gate_cmp_armed,
    gate_cmp_alarm,
    cmp_pair_fault,
    cmp_selftest_fault,
    cmp_selftest_busy,
    cmp_selftest_status,
    cfg_triple,
    rb_freeze_third,
    rb_freeze_check,
    rb_tap_donor,
    rb_donor_sel,
    restore_uncorr_third,
    cmp_third_mask,
    cmp_third_alarm,
    cmp_vote_main,
    cmp_vote_check,
    cmp_vote_split,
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
    cfg_split,
    cfg_boot_addr1,
    core1_ctl_halt,
    core1_irq_ext,
    core1_irq_timer,
    core1_irq_soft,
    core1_debug_req,
    core1_imem_req_valid,
    core1_imem_req_addr,
    core1_imem_req_ready,
    core1_imem_rsp_valid,
    core1_imem_rsp_data,
    core1_imem_rsp_err,
    core1_dmem_req_valid,
    core1_dmem_req_addr,
    core1_dmem_req_size,
    core1_dmem_req_write,
    core1_dmem_req_amo,
    core1_dmem_req_wdata,
    core1_dmem_req_ready,
    core1_dmem_rsp_valid,
    core1_dmem_rsp_rdata,
    core1_dmem_rsp_err,
    core1_dev_req_valid,
    core1_dev_req_addr,
    core1_dev_req_size,
    core1_dev_req_write,
    core1_dev_req_wdata,
    core1_dev_req_priv,
    core1_dev_rsp_valid,
    core1_dev_rsp_rdata,
    core1_dev_rsp_err
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_regmap.vh"
  `include "cw_recovery.vh"

  input wire clk;
  input wire rst_n;

  // island inputs of the lockstep hart
  input wire irq_ext;
  input wire irq_timer;
  input wire irq_soft;
  input wire debug_req;
  input wire [CW_XLEN-1:0] mtime;

  // configuration and control
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire [CW_ADDR_W-1:0] cfg_debug_addr;
  input wire [CW_REG_DATA_W-1:0] cfg_selftest_period;
  input wire ctl_halt;

  // rollback controller, checkpoint engine and replay log
  input wire rb_flush;
  input wire rb_input_hold;
  input wire rb_irq_holdoff;
  input wire rb_ckpt_req;
  input wire rb_replay_active;
  input wire rb_replay_event_valid;
  input wire [CW_STEP_W-1:0] rb_replay_event_step;
  input wire [CW_REPLAY_KIND_W-1:0] rb_replay_event_kind;
  input wire [CW_CAUSE_W-1:0] rb_replay_event_cause;
  input wire rb_replay_read_valid;
  input wire [CW_XLEN-1:0] rb_replay_read_value;
  input wire rb_restore_valid;
  input wire [CW_ARCH_IDX_W-1:0] rb_restore_index;
  input wire [CW_RESTORE_CODE_W-1:0] rb_restore_code;
  output wire restore_uncorr_main;
  output wire restore_uncorr_check;

  // main core instruction fetch
  output wire main_imem_req_valid;
  output wire [CW_ADDR_W-1:0] main_imem_req_addr;
  input wire main_imem_req_ready;
  input wire main_imem_rsp_valid;
  input wire [CW_XLEN-1:0] main_imem_rsp_data;
  input wire main_imem_rsp_err;

  // main core tcm data
  output wire main_dmem_req_valid;
  output wire [CW_ADDR_W-1:0] main_dmem_req_addr;
  output wire [CW_SIZE_W-1:0] main_dmem_req_size;
  output wire main_dmem_req_write;
  output wire [CW_AMO_OP_W-1:0] main_dmem_req_amo;
  output wire [CW_XLEN-1:0] main_dmem_req_wdata;
  input wire main_dmem_req_ready;
  input wire main_dmem_rsp_valid;
  input wire [CW_XLEN-1:0] main_dmem_rsp_rdata;
  input wire main_dmem_rsp_err;

  // main core device port
  output wire main_dev_req_valid;
  output wire [CW_ADDR_W-1:0] main_dev_req_addr;
  output wire [CW_SIZE_W-1:0] main_dev_req_size;
  output wire main_dev_req_write;
  output wire [CW_XLEN-1:0] main_dev_req_wdata;
  output wire main_dev_req_priv;
  input wire main_dev_rsp_valid;
  input wire [CW_XLEN-1:0] main_dev_rsp_rdata;
  input wire main_dev_rsp_err;

  // main core retire port, status and state tap, undelayed
  output wire main_ret_valid;
  output wire [CW_STEP_W-1:0] main_ret_step;
  output wire main_ret_input_read;
  output wire [CW_TRAP_KIND_W-1:0] main_ret_trap_kind;
  output wire [CW_CAUSE_W-1:0] main_ret_trap_cause;
  output wire main_stat_idle;
  output wire main_stat_wfi;
  output wire main_ckpt_hold;
  output wire main_ckpt_tap_valid;
  output wire [CW_TAP_W-1:0] main_ckpt_tap_data;

  // main core retire port as compared, two cycles after the core
  output wire cmp_ret_valid;
  output wire [CW_INSN_W-1:0] cmp_ret_insn;
  output wire [CW_STEP_W-1:0] cmp_ret_step;
  output wire [CW_REG_IDX_W-1:0] cmp_ret_rd;
  output wire cmp_ret_rd_we;
  output wire [CW_XLEN-1:0] cmp_ret_rd_data;
  output wire cmp_ret_input_read;
  output wire [CW_TRAP_KIND_W-1:0] cmp_ret_trap_kind;
  output wire [CW_CAUSE_W-1:0] cmp_ret_trap_cause;

  // comparator
  input wire cmp_mask;
  output wire cmp_alarm;
  output wire gate_cmp_armed;
  output wire gate_cmp_alarm;
  output wire cmp_pair_fault;
  output wire cmp_selftest_fault;
  output wire cmp_selftest_busy;
  output wire [CW_REG_DATA_W-1:0] cmp_selftest_status;

  // triple-core mode, freeze and state tap of the donor
  input wire cfg_triple;
  input wire rb_freeze_third;
  input wire rb_freeze_check;
  input wire rb_tap_donor;
  input wire rb_donor_sel;
  output wire restore_uncorr_third;

  // third-core alarm and vote, two cycles after the main/checker alarm of the same cycle
  input wire cmp_third_mask;
  output wire cmp_third_alarm;
  output wire cmp_vote_main;
  output wire cmp_vote_check;
  output wire cmp_vote_split;

  // donor state tap and retire port, undelayed
  output wire donor_tap_valid;
  output wire [CW_TAP_W-1:0] donor_tap_data;
  output wire donor_ret_valid;
  output wire [CW_STEP_W-1:0] donor_ret_step;
  output wire [CW_REG_IDX_W-1:0] donor_ret_rd;
  output wire donor_ret_rd_we;
  output wire [CW_XLEN-1:0] donor_ret_rd_data;

  // state signatures of the three cores, undelayed
  output wire [CW_XLEN-1:0] main_sig_value;
  output wire [CW_XLEN-1:0] check_sig_value;
  output wire [CW_XLEN-1:0] third_sig_value;

  // signatures as the compares see them, the reference of the recovery point
  output wire [CW_XLEN-1:0] main_sig_d2;
  output wire [CW_XLEN-1:0] main_sig_d4;
  output wire [CW_XLEN-1:0] check_sig_d2;

  // split mode, the checker core runs as core 1 on its own inputs
  input wire cfg_split;
  input wire [CW_ADDR_W-1:0] cfg_boot_addr1;
  input wire core1_ctl_halt;
  input wire core1_irq_ext;
  input wire core1_irq_timer;
  input wire core1_irq_soft;
  input wire core1_debug_req;

  // core 1 instruction fetch, tcm data and device port
  output wire core1_imem_req_valid;
  output wire [CW_ADDR_W-1:0] core1_imem_req_addr;
  input wire core1_imem_req_ready;
  input wire core1_imem_rsp_valid;
  input wire [CW_XLEN-1:0] core1_imem_rsp_data;
  input wire core1_imem_rsp_err;
  output wire core1_dmem_req_valid;
  output wire [CW_ADDR_W-1:0] core1_dmem_req_addr;
  output wire [CW_SIZE_W-1:0] core1_dmem_req_size;
  output wire core1_dmem_req_write;
  output wire [CW_AMO_OP_W-1:0] core1_dmem_req_amo;
  output wire [CW_XLEN-1:0] core1_dmem_req_wdata;
  input wire core1_dmem_req_ready;
  input wire core1_dmem_rsp_valid;
  input wire [CW_XLEN-1:0] core1_dmem_rsp_rdata;
  input wire core1_dmem_rsp_err;
  output wire core1_dev_req_valid;
  output wire [CW_ADDR_W-1:0] core1_dev_req_addr;
  output wire [CW_SIZE_W-1:0] core1_dev_req_size;
  output wire core1_dev_req_write;
  output wire [CW_XLEN-1:0] core1_dev_req_wdata;
  output wire core1_dev_req_priv;
  input wire core1_dev_rsp_valid;
  input wire [CW_XLEN-1:0] core1_dev_rsp_rdata;
  input wire core1_dev_rsp_err;

  // lane widths of the compared outputs
  localparam FETCH_W = 1 + CW_ADDR_W;
  localparam DATA_W = 1 + CW_ADDR_W + CW_SIZE_W + 1 + CW_AMO_OP_W + CW_XLEN;
  localparam DEV_W = 1 + CW_ADDR_W + CW_SIZE_W + 1 + CW_XLEN + 1;
  localparam RETIRE_W = 1 + CW_XLEN + CW_INSN_W + CW_STEP_W + CW_REG_IDX_W + 1 + CW_XLEN + 1 +
      CW_TRAP_KIND_W + CW_CAUSE_W + CW_XLEN;
  localparam SIG_W = CW_XLEN;
  localparam CKPT_W = 2 + CW_XLEN;
  localparam STATUS_W = 2 + 3;
  localparam MAIN_OUT_W = FETCH_W + DATA_W + DEV_W + RETIRE_W + SIG_W + CKPT_W + STATUS_W;
  localparam SIG_LSB = CKPT_W + STATUS_W;

  // every input of the core, in the order of the checker copy
  localparam CORE_IN_W = 2 * CW_ADDR_W + CW_XLEN + 4 + (3 + CW_XLEN) + (3 + CW_XLEN) +
      (2 + CW_XLEN) + (4 + CW_XLEN) + (3 + CW_STEP_W + CW_REPLAY_KIND_W + CW_CAUSE_W + CW_XLEN) +
      1 + (1 + CW_ARCH_IDX_W + CW_RESTORE_CODE_W);

  localparam HAS_TRIPLE = CW_HAS_TRIPLE;

  localparam DONOR_THIRD = 1'b0;

  wire check_rst_n;

  // after a change of MODE.SPLIT in boot hold the checker keeps the state of core 1 for a few
  // cycles, so the comparators see the main outputs on both sides until it has followed the
  // skewed inputs again
  localparam CMP_SPLIT_HOLD = 4;

  // core 1 in split mode: hart id 1 and the debug entry in its own half of the itcm
  localparam [CW_XLEN-1:0] CORE1_HART_ID = 1;
  localparam [CW_ADDR_W-1:0] CORE1_HALF = 32'h0000_8000;

  wire [CORE_IN_W-1:0] check_in_used;
  wire cmp_split;
  wire [CW_REG_DATA_W-1:0] cmp_selftest_period;
  reg pair_split_q;
  wire pair_split;

  // registered island inputs
  reg in_irq_ext_q;
  reg in_irq_timer_q;
  reg in_irq_soft_q;
  reg in_debug_req_q;
  reg [CW_XLEN-1:0] in_mtime_q;

  // main core inputs
  wire [CW_ADDR_W-1:0] main_cfg_boot_addr;
  wire [CW_ADDR_W-1:0] main_cfg_debug_addr;
  wire [CW_XLEN-1:0] main_cfg_hart_id;
  wire main_cfg_split;
  wire main_ctl_halt;
  wire main_ctl_flush;
  wire main_ctl_input_hold;
  wire main_irq_ext;
  wire main_irq_timer;
  wire main_irq_soft;
  wire main_debug_req;
  wire main_replay_active;
  wire main_replay_event_valid;
  wire [CW_STEP_W-1:0] main_replay_event_step;
  wire [CW_REPLAY_KIND_W-1:0] main_replay_event_kind;
  wire [CW_CAUSE_W-1:0] main_replay_event_cause;
  wire main_replay_read_valid;
  wire [CW_XLEN-1:0] main_replay_read_value;
  wire main_ckpt_req;
  wire main_restore_valid;
  wire [CW_ARCH_IDX_W-1:0] main_restore_index;
  wire [CW_RESTORE_CODE_W-1:0] main_restore_code;
  wire [CW_XLEN-1:0] main_restore_data;
  wire main_restore_single;
  wire main_restore_double;
  wire [CW_TCM_CHECK_W-1:0] main_restore_syndrome;

  // main core outputs
  wire [CW_XLEN-1:0] main_ret_pc;
  wire [CW_INSN_W-1:0] main_ret_insn;
  wire [CW_REG_IDX_W-1:0] main_ret_rd;
  wire main_ret_rd_we;
  wire [CW_XLEN-1:0] main_ret_rd_data;
  wire [CW_XLEN-1:0] main_ret_trap_tval;
  wire [CW_XLEN-1:0] main_sig;
  wire [CW_PRIV_W-1:0] main_stat_priv;
  wire main_stat_debug_mode;
  wire [CW_XLEN-1:0] main_tap_fold;

  // checker core inputs, the main inputs two cycles late
  wire [CORE_IN_W-1:0] main_in_bus;
  wire [CORE_IN_W-1:0] check_in_bus;
  wire [CW_ADDR_W-1:0] check_cfg_boot_addr;
  wire [CW_ADDR_W-1:0] check_cfg_debug_addr;
  wire [CW_XLEN-1:0] check_cfg_hart_id;
  wire check_cfg_split;
  wire check_ctl_halt;
  wire check_ctl_flush;
  wire check_ctl_input_hold;
  wire check_imem_req_ready;
  wire check_imem_rsp_valid;
  wire [CW_XLEN-1:0] check_imem_rsp_data;
  wire check_imem_rsp_err;
  wire check_dmem_req_ready;
  wire check_dmem_rsp_valid;
  wire [CW_XLEN-1:0] check_dmem_rsp_rdata;
  wire check_dmem_rsp_err;
  wire check_dev_rsp_valid;
  wire [CW_XLEN-1:0] check_dev_rsp_rdata;
  wire check_dev_rsp_err;
  wire check_irq_ext;
  wire check_irq_timer;
  wire check_irq_soft;
  wire check_debug_req;
  wire [CW_XLEN-1:0] check_mtime;
  wire check_replay_active;
  wire check_replay_event_valid;
  wire [CW_STEP_W-1:0] check_replay_event_step;
  wire [CW_REPLAY_KIND_W-1:0] check_replay_event_kind;
  wire [CW_CAUSE_W-1:0] check_replay_event_cause;
  wire check_replay_read_valid;
  wire [CW_XLEN-1:0] check_replay_read_value;
  wire check_ckpt_req;
  wire check_restore_valid;
  wire [CW_ARCH_IDX_W-1:0] check_restore_index;
  wire [CW_RESTORE_CODE_W-1:0] check_restore_code;
  wire [CW_XLEN-1:0] check_restore_data;
  wire check_restore_single;
  wire check_restore_double;
  wire [CW_TCM_CHECK_W-1:0] check_restore_syndrome;
  wire check_ctl_freeze;
  wire check_ctl_tap;

  // checker core outputs
  wire check_imem_req_valid;
  wire [CW_ADDR_W-1:0] check_imem_req_addr;
  wire check_dmem_req_valid;
  wire [CW_ADDR_W-1:0] check_dmem_req_addr;
  wire [CW_SIZE_W-1:0] check_dmem_req_size;
  wire check_dmem_req_write;
  wire [CW_AMO_OP_W-1:0] check_dmem_req_amo;
  wire [CW_XLEN-1:0] check_dmem_req_wdata;
  wire check_dev_req_valid;
  wire [CW_ADDR_W-1:0] check_dev_req_addr;
  wire [CW_SIZE_W-1:0] check_dev_req_size;
  wire check_dev_req_write;
  wire [CW_XLEN-1:0] check_dev_req_wdata;
  wire check_dev_req_priv;
  wire check_ckpt_hold;
  wire check_ckpt_tap_valid;
  wire [CW_TAP_W-1:0] check_ckpt_tap_data;
  wire check_ret_valid;
  wire [CW_XLEN-1:0] check_ret_pc;
  wire [CW_INSN_W-1:0] check_ret_insn;
  wire [CW_STEP_W-1:0] check_ret_step;
  wire [CW_REG_IDX_W-1:0] check_ret_rd;
  wire check_ret_rd_we;
  wire [CW_XLEN-1:0] check_ret_rd_data;
  wire check_ret_input_read;
  wire [CW_TRAP_KIND_W-1:0] check_ret_trap_kind;
  wire [CW_CAUSE_W-1:0] check_ret_trap_cause;
  wire [CW_XLEN-1:0] check_ret_trap_tval;
  wire [CW_XLEN-1:0] check_sig;
  wire [CW_PRIV_W-1:0] check_stat_priv;
  wire check_stat_debug_mode;
  wire check_stat_wfi;
  wire check_stat_idle;
  wire [CW_XLEN-1:0] check_tap_fold;

  // vote compares
  wire [MAIN_OUT_W-1:0] check_out_bus;
  wire [MAIN_OUT_W-1:0] third_out_bus;
  wire [MAIN_OUT_W-1:0] check_out_d2;
  wire [MAIN_OUT_W-1:0] main_out_d4;
  wire third_rst_n;
  wire [CORE_IN_W-1:0] third_in_bus;

  // compared lanes
  wire [MAIN_OUT_W-1:0] main_out_bus;
  wire [MAIN_OUT_W-1:0] main_out_d2;
  wire [FETCH_W-1:0] cmp_main_fetch;
  wire [DATA_W-1:0] cmp_main_data;
  wire [DEV_W-1:0] cmp_main_dev;
  wire [RETIRE_W-1:0] cmp_main_retire;
  wire [SIG_W-1:0] cmp_main_sig;
  wire [CKPT_W-1:0] cmp_main_ckpt;
  wire [STATUS_W-1:0] cmp_main_status;
  wire [FETCH_W-1:0] cmp_check_fetch;
  wire [DATA_W-1:0] cmp_check_data;
  wire [DEV_W-1:0] cmp_check_dev;
  wire [RETIRE_W-1:0] cmp_check_retire;
  wire [SIG_W-1:0] cmp_check_sig;
  wire [CKPT_W-1:0] cmp_check_ckpt;
  wire [STATUS_W-1:0] cmp_check_status;
  wire [CW_XLEN-1:0] cmp_ret_pc;
  wire [CW_XLEN-1:0] cmp_ret_trap_tval;

  // comparator
  wire cmp_armed;
  wire cmp_rail_a;
  wire cmp_rail_b_n;
  wire cmp_alarm_unit;
  wire cmp_window_a;
  wire cmp_window_b;
  wire cmp_pass_commit;
  wire cmp_pass_drop;

  // interrupts, debug request and time sampled once, so both cores see one value
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_irq_ext_q <= 1'b0;
      in_irq_timer_q <= 1'b0;
      in_irq_soft_q <= 1'b0;
      in_debug_req_q <= 1'b0;
      in_mtime_q <= {CW_XLEN{1'b0}};
    end else begin
      in_irq_ext_q <= irq_ext;
      in_irq_timer_q <= irq_timer;
      in_irq_soft_q <= irq_soft;
      in_debug_req_q <= debug_req;
      in_mtime_q <= mtime;
    end
  end

  // main core inputs
  assign main_cfg_boot_addr = cfg_boot_addr;
  assign main_cfg_debug_addr = cfg_debug_addr;
  assign main_cfg_hart_id = {CW_XLEN{1'b0}};
  assign main_cfg_split = cfg_split;
  assign main_ctl_halt = ctl_halt;
  assign main_ctl_flush = rb_flush;
  assign main_ctl_input_hold = rb_input_hold;

  // live interrupts and debug request held off while the gate record is armed
  assign main_irq_ext = in_irq_ext_q & ~rb_irq_holdoff;
  assign main_irq_timer = in_irq_timer_q & ~rb_irq_holdoff;
  assign main_irq_soft = in_irq_soft_q & ~rb_irq_holdoff;
  assign main_debug_req = in_debug_req_q & ~rb_irq_holdoff;

  assign main_replay_active = rb_replay_active;
  assign main_replay_event_valid = rb_replay_event_valid;
  assign main_replay_event_step = rb_replay_event_step;
  assign main_replay_event_kind = rb_replay_event_kind;
  assign main_replay_event_cause = rb_replay_event_cause;
  assign main_replay_read_valid = rb_replay_read_valid;
  assign main_replay_read_value = rb_replay_read_value;
  assign main_ckpt_req = rb_ckpt_req;
  assign main_restore_valid = rb_restore_valid;
  assign main_restore_index = rb_restore_index;
  assign main_restore_code = rb_restore_code;

  // restore words are decoded once for each core, so a flip after the decoder reaches one core only
  cw_secded_dec #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_main_restore_dec (
      .dec_code    (main_restore_code),
      .dec_addr    (main_restore_index),
      .dec_data    (main_restore_data),
      .dec_single  (main_restore_single),
      .dec_double  (main_restore_double),
      .dec_syndrome(main_restore_syndrome)
  );

  assign restore_uncorr_main = main_restore_valid & main_restore_double;

  cw_core u_main (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_boot_addr     (main_cfg_boot_addr),
      .cfg_debug_addr    (main_cfg_debug_addr),
      .cfg_hart_id       (main_cfg_hart_id),
      .cfg_split         (main_cfg_split),
      .ctl_halt          (main_ctl_halt),
      .ctl_flush         (main_ctl_flush),
      .ctl_input_hold    (main_ctl_input_hold),
      .ctl_freeze        (1'b0),
      .ctl_tap           (1'b0),
      .imem_req_valid    (main_imem_req_valid),
      .imem_req_addr     (main_imem_req_addr),
      .imem_req_ready    (main_imem_req_ready),
      .imem_rsp_valid    (main_imem_rsp_valid),
      .imem_rsp_data     (main_imem_rsp_data),
      .imem_rsp_err      (main_imem_rsp_err),
      .dmem_req_valid    (main_dmem_req_valid),
      .dmem_req_addr     (main_dmem_req_addr),
      .dmem_req_size     (main_dmem_req_size),
      .dmem_req_write    (main_dmem_req_write),
      .dmem_req_amo      (main_dmem_req_amo),
      .dmem_req_wdata    (main_dmem_req_wdata),
      .dmem_req_ready    (main_dmem_req_ready),
      .dmem_rsp_valid    (main_dmem_rsp_valid),
      .dmem_rsp_rdata    (main_dmem_rsp_rdata),
      .dmem_rsp_err      (main_dmem_rsp_err),
      .dev_req_valid     (main_dev_req_valid),
      .dev_req_addr      (main_dev_req_addr),
      .dev_req_size      (main_dev_req_size),
      .dev_req_write     (main_dev_req_write),
      .dev_req_wdata     (main_dev_req_wdata),
      .dev_req_priv      (main_dev_req_priv),
      .dev_rsp_valid     (main_dev_rsp_valid),
      .dev_rsp_rdata     (main_dev_rsp_rdata),
      .dev_rsp_err       (main_dev_rsp_err),
      .irq_ext           (main_irq_ext),
      .irq_timer         (main_irq_timer),
      .irq_soft          (main_irq_soft),
      .debug_req         (main_debug_req),
      .mtime             (in_mtime_q),
      .replay_active     (main_replay_active),
      .replay_event_valid(main_replay_event_valid),
      .replay_event_step (main_replay_event_step),
      .replay_event_kind (main_replay_event_kind),
      .replay_event_cause(main_replay_event_cause),
      .replay_read_valid (main_replay_read_valid),
      .replay_read_value (main_replay_read_value),
      .ckpt_req          (main_ckpt_req),
      .ckpt_hold         (main_ckpt_hold),
      .ckpt_tap_valid    (main_ckpt_tap_valid),
      .ckpt_tap_data     (main_ckpt_tap_data),
      .restore_valid     (main_restore_valid),
      .restore_index     (main_restore_index),
      .restore_data      (main_restore_data),
      .ret_valid         (main_ret_valid),
      .ret_pc            (main_ret_pc),
      .ret_insn          (main_ret_insn),
      .ret_step          (main_ret_step),
      .ret_rd            (main_ret_rd),
      .ret_rd_we         (main_ret_rd_we),
      .ret_rd_data       (main_ret_rd_data),
      .ret_input_read    (main_ret_input_read),
      .ret_trap_kind     (main_ret_trap_kind),
      .ret_trap_cause    (main_ret_trap_cause),
      .ret_trap_tval     (main_ret_trap_tval),
      .sig_value         (main_sig),
      .stat_priv         (main_stat_priv),
      .stat_debug_mode   (main_stat_debug_mode),
      .stat_wfi          (main_stat_wfi),
      .stat_idle         (main_stat_idle)
  );

  // checker input copy
  assign main_in_bus = {
    main_cfg_boot_addr,
    main_cfg_debug_addr,
    main_cfg_hart_id,
    main_cfg_split,
    main_ctl_halt,
    main_ctl_flush,
    main_ctl_input_hold,
    main_imem_req_ready,
    main_imem_rsp_valid,
    main_imem_rsp_data,
    main_imem_rsp_err,
    main_dmem_req_ready,
    main_dmem_rsp_valid,
    main_dmem_rsp_rdata,
    main_dmem_rsp_err,
    main_dev_rsp_valid,
    main_dev_rsp_rdata,
    main_dev_rsp_err,
    main_irq_ext,
    main_irq_timer,
    main_irq_soft,
    main_debug_req,
    in_mtime_q,
    main_replay_active,
    main_replay_event_valid,
    main_replay_event_step,
    main_replay_event_kind,
    main_replay_event_cause,
    main_replay_read_valid,
    main_replay_read_value,
    main_ckpt_req,
    main_restore_valid,
    main_restore_index,
    main_restore_code
  };

  assign {
    check_cfg_boot_addr,
    check_cfg_debug_addr,
    check_cfg_hart_id,
    check_cfg_split,
    check_ctl_halt,
    check_ctl_flush,
    check_ctl_input_hold,
    check_imem_req_ready,
    check_imem_rsp_valid,
    check_imem_rsp_data,
    check_imem_rsp_err,
    check_dmem_req_ready,
    check_dmem_rsp_valid,
    check_dmem_rsp_rdata,
    check_dmem_rsp_err,
    check_dev_rsp_valid,
    check_dev_rsp_rdata,
    check_dev_rsp_err,
    check_irq_ext,
    check_irq_timer,
    check_irq_soft,
    check_debug_req,
    check_mtime,
    check_replay_active,
    check_replay_event_valid,
    check_replay_event_step,
    check_replay_event_kind,
    check_replay_event_cause,
    check_replay_read_valid,
    check_replay_read_value,
    check_ckpt_req,
    check_restore_valid,
    check_restore_index,
    check_restore_code
  } = check_in_used;

  cw_secded_dec #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_check_restore_dec (
      .dec_code    (check_restore_code),
      .dec_addr    (check_restore_index),
      .dec_data    (check_restore_data),
      .dec_single  (check_restore_single),
      .dec_double  (check_restore_double),
      .dec_syndrome(check_restore_syndrome)
  );

  assign restore_uncorr_check = check_restore_valid & check_restore_double;

  // the checker's requests are never served, and its outputs reach only the comparator
  cw_core u_check (
      .clk               (clk),
      .rst_n             (check_rst_n),
      .cfg_boot_addr     (check_cfg_boot_addr),
      .cfg_debug_addr    (check_cfg_debug_addr),
      .cfg_hart_id       (check_cfg_hart_id),
      .cfg_split         (check_cfg_split),
      .ctl_halt          (check_ctl_halt),
      .ctl_flush         (check_ctl_flush),
      .ctl_input_hold    (check_ctl_input_hold),
      .ctl_freeze        (check_ctl_freeze),
      .ctl_tap           (check_ctl_tap),
      .imem_req_valid    (check_imem_req_valid),
      .imem_req_addr     (check_imem_req_addr),
      .imem_req_ready    (check_imem_req_ready),
      .imem_rsp_valid    (check_imem_rsp_valid),
      .imem_rsp_data     (check_imem_rsp_data),
      .imem_rsp_err      (check_imem_rsp_err),
      .dmem_req_valid    (check_dmem_req_valid),
      .dmem_req_addr     (check_dmem_req_addr),
      .dmem_req_size     (check_dmem_req_size),
      .dmem_req_write    (check_dmem_req_write),
      .dmem_req_amo      (check_dmem_req_amo),
      .dmem_req_wdata    (check_dmem_req_wdata),
      .dmem_req_ready    (check_dmem_req_ready),
      .dmem_rsp_valid    (check_dmem_rsp_valid),
      .dmem_rsp_rdata    (check_dmem_rsp_rdata),
      .dmem_rsp_err      (check_dmem_rsp_err),
      .dev_req_valid     (check_dev_req_valid),
      .dev_req_addr      (check_dev_req_addr),
      .dev_req_size      (check_dev_req_size),
      .dev_req_write     (check_dev_req_write),
      .dev_req_wdata     (check_dev_req_wdata),
      .dev_req_priv      (check_dev_req_priv),
      .dev_rsp_valid     (check_dev_rsp_valid),
      .dev_rsp_rdata     (check_dev_rsp_rdata),
      .dev_rsp_err       (check_dev_rsp_err),
      .irq_ext           (check_irq_ext),
      .irq_timer         (check_irq_timer),
      .irq_soft          (check_irq_soft),
      .debug_req         (check_debug_req),
      .mtime             (check_mtime),
      .replay_active     (check_replay_active),
      .replay_event_valid(check_replay_event_valid),
      .replay_event_step (check_replay_event_step),
      .replay_event_kind (check_replay_event_kind),
      .replay_event_cause(check_replay_event_cause),
      .replay_read_valid (check_replay_read_valid),
      .replay_read_value (check_replay_read_value),
      .ckpt_req          (check_ckpt_req),
      .ckpt_hold         (check_ckpt_hold),
      .ckpt_tap_valid    (check_ckpt_tap_valid),
      .ckpt_tap_data     (check_ckpt_tap_data),
      .restore_valid     (check_restore_valid),
      .restore_index     (check_restore_index),
      .restore_data      (check_restore_data),
      .ret_valid         (check_ret_valid),
      .ret_pc            (check_ret_pc),
      .ret_insn          (check_ret_insn),
      .ret_step          (check_ret_step),
      .ret_rd            (check_ret_rd),
      .ret_rd_we         (check_ret_rd_we),
      .ret_rd_data       (check_ret_rd_data),
      .ret_input_read    (check_ret_input_read),
      .ret_trap_kind     (check_ret_trap_kind),
      .ret_trap_cause    (check_ret_trap_cause),
      .ret_trap_tval     (check_ret_trap_tval),
      .sig_value         (check_sig),
      .stat_priv         (check_stat_priv),
      .stat_debug_mode   (check_stat_debug_mode),
      .stat_wfi          (check_stat_wfi),
      .stat_idle         (check_stat_idle)
  );

  // state tap compared through a fold, the full tap goes to the checkpoint engine
  cw_tap_fold u_main_fold (
      .fold_tap  (main_ckpt_tap_data),
      .fold_value(main_tap_fold)
  );

  cw_tap_fold u_check_fold (
      .fold_tap  (check_ckpt_tap_data),
      .fold_value(check_tap_fold)
  );

  // main outputs delayed to meet the checker's
  assign main_out_bus = {
    main_imem_req_valid,
    main_imem_req_addr,
    main_dmem_req_valid,
    main_dmem_req_addr,
    main_dmem_req_size,
    main_dmem_req_write,
    main_dmem_req_amo,
    main_dmem_req_wdata,
    main_dev_req_valid,
    main_dev_req_addr,
    main_dev_req_size,
    main_dev_req_write,
    main_dev_req_wdata,
    main_dev_req_priv,
    main_ret_valid,
    main_ret_pc,
    main_ret_insn,
    main_ret_step,
    main_ret_rd,
    main_ret_rd_we,
    main_ret_rd_data,
    main_ret_input_read,
    main_ret_trap_kind,
    main_ret_trap_cause,
    main_ret_trap_tval,
    main_sig,
    main_ckpt_hold,
    main_ckpt_tap_valid,
    main_tap_fold,
    main_stat_priv,
    main_stat_debug_mode,
    main_stat_wfi,
    main_stat_idle
  };

  assign {
    cmp_main_fetch,
    cmp_main_data,
    cmp_main_dev,
    cmp_main_retire,
    cmp_main_sig,
    cmp_main_ckpt,
    cmp_main_status
  } = main_out_d2;

  // checker outputs as the main bus, for the vote
  assign check_out_bus = {
    check_imem_req_valid,
    check_imem_req_addr,
    check_dmem_req_valid,
    check_dmem_req_addr,
    check_dmem_req_size,
    check_dmem_req_write,
    check_dmem_req_amo,
    check_dmem_req_wdata,
    check_dev_req_valid,
    check_dev_req_addr,
    check_dev_req_size,
    check_dev_req_write,
    check_dev_req_wdata,
    check_dev_req_priv,
    check_ret_valid,
    check_ret_pc,
    check_ret_insn,
    check_ret_step,
    check_ret_rd,
    check_ret_rd_we,
    check_ret_rd_data,
    check_ret_input_read,
    check_ret_trap_kind,
    check_ret_trap_cause,
    check_ret_trap_tval,
    check_sig,
    check_ckpt_hold,
    check_ckpt_tap_valid,
    check_tap_fold,
    check_stat_priv,
    check_stat_debug_mode,
    check_stat_wfi,
    check_stat_idle
  };

  // every delay line of the checker, the third core and the vote compares
  cw_skew_bank #(
      .IN_W  (CORE_IN_W),
      .OUT_W (MAIN_OUT_W),
      .TRIPLE(HAS_TRIPLE)
  ) u_skew (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_triple       (cfg_triple),
      .skew_main_in     (main_in_bus),
      .skew_main_out    (main_out_bus),
      .skew_check_out   (check_out_bus),
      .skew_check_rst_n (check_rst_n),
      .skew_check_in    (check_in_bus),
      .skew_main_out_d2 (main_out_d2),
      .skew_third_rst_n (third_rst_n),
      .skew_third_in    (third_in_bus),
      .skew_check_out_d2(check_out_d2),
      .skew_main_out_d4 (main_out_d4)
  );

  assign {
    cmp_ret_valid,
    cmp_ret_pc,
    cmp_ret_insn,
    cmp_ret_step,
    cmp_ret_rd,
    cmp_ret_rd_we,
    cmp_ret_rd_data,
    cmp_ret_input_read,
    cmp_ret_trap_kind,
    cmp_ret_trap_cause,
    cmp_ret_trap_tval
  } = cmp_main_retire;

  // in split mode both sides of every lane carry the main outputs, so the comparators raise no
  // alarm and the boot self-test still finds each lane able to fire
  assign cmp_check_fetch = cmp_split ? cmp_main_fetch : {check_imem_req_valid, check_imem_req_addr};
  assign cmp_check_data = cmp_split ? cmp_main_data : {
    check_dmem_req_valid,
    check_dmem_req_addr,
    check_dmem_req_size,
    check_dmem_req_write,
    check_dmem_req_amo,
    check_dmem_req_wdata
  };
  assign cmp_check_dev = cmp_split ? cmp_main_dev : {
    check_dev_req_valid,
    check_dev_req_addr,
    check_dev_req_size,
    check_dev_req_write,
    check_dev_req_wdata,
    check_dev_req_priv
  };
  assign cmp_check_retire = cmp_split ? cmp_main_retire : {
    check_ret_valid,
    check_ret_pc,
    check_ret_insn,
    check_ret_step,
    check_ret_rd,
    check_ret_rd_we,
    check_ret_rd_data,
    check_ret_input_read,
    check_ret_trap_kind,
    check_ret_trap_cause,
    check_ret_trap_tval
  };
  assign cmp_check_sig = cmp_split ? cmp_main_sig : check_sig;
  assign cmp_check_ckpt = cmp_split ? cmp_main_ckpt :
      {check_ckpt_hold, check_ckpt_tap_valid, check_tap_fold};
  assign cmp_check_status = cmp_split ? cmp_main_status : {
    check_stat_priv, check_stat_debug_mode, check_stat_wfi, check_stat_idle
  };

  // No periodic self-test in split mode. Split mode takes effect in the first cycle out of boot
  // hold, so the self-test keeps running in boot hold after MODE.SPLIT is written and stops in
  // that cycle. While the cores are held the mode they last ran in stays.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_split_q <= 1'b0;
    end else if (!core1_ctl_halt) begin
      pair_split_q <= cfg_split;
    end
  end

  assign pair_split = core1_ctl_halt ? pair_split_q : cfg_split;
  assign cmp_selftest_period = pair_split ? {CW_REG_DATA_W{1'b0}} : cfg_selftest_period;

  // comparator, armed after the skew has filled
  cw_cmp #(
      .FETCH_W (FETCH_W),
      .DATA_W  (DATA_W),
      .DEV_W   (DEV_W),
      .RETIRE_W(RETIRE_W),
      .SIG_W   (SIG_W),
      .CKPT_W  (CKPT_W),
      .STATUS_W(STATUS_W),
      .TRIPLE  (HAS_TRIPLE)
  ) u_cmp (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmp_mask           (cmp_mask),
      .cmp_main_fetch     (cmp_main_fetch),
      .cmp_check_fetch    (cmp_check_fetch),
      .cmp_main_data      (cmp_main_data),
      .cmp_check_data     (cmp_check_data),
      .cmp_main_dev       (cmp_main_dev),
      .cmp_check_dev      (cmp_check_dev),
      .cmp_main_retire    (cmp_main_retire),
      .cmp_check_retire   (cmp_check_retire),
      .cmp_main_sig       (cmp_main_sig),
      .cmp_check_sig      (cmp_check_sig),
      .cmp_main_ckpt      (cmp_main_ckpt),
      .cmp_check_ckpt     (cmp_check_ckpt),
      .cmp_main_status    (cmp_main_status),
      .cmp_check_status   (cmp_check_status),
      .cmp_triple         (cfg_triple),
      .cmp_third_mask     (cmp_third_mask),
      .cmp_third_out      (third_out_bus),
      .cmp_check_out_d2   (check_out_d2),
      .cmp_main_out_d4    (main_out_d4),
      .cmp_selftest_period(cmp_selftest_period),
      .cmp_armed          (cmp_armed),
      .cmp_rail_a         (cmp_rail_a),
      .cmp_rail_b_n       (cmp_rail_b_n),
      .cmp_alarm          (cmp_alarm_unit),
      .cmp_window_a       (cmp_window_a),
      .cmp_window_b       (cmp_window_b),
      .cmp_pair_fault     (cmp_pair_fault),
      .cmp_third_alarm    (cmp_third_alarm),
      .cmp_vote_main      (cmp_vote_main),
      .cmp_vote_check     (cmp_vote_check),
      .cmp_vote_split     (cmp_vote_split),
      .cmp_selftest_fault (cmp_selftest_fault),
      .cmp_selftest_busy  (cmp_selftest_busy),
      .cmp_selftest_status(cmp_selftest_status)
  );

  // the gate sees two copies of the compare result, each built from both rails, so that one
  // stuck net cannot let an uncompared access out
  cw_cmp_pass u_pass_commit (
      .pass_rail_a  (cmp_rail_a),
      .pass_rail_b_n(cmp_rail_b_n),
      .pass_window_a(cmp_window_a),
      .pass_window_b(cmp_window_b),
      .pass_ok      (cmp_pass_commit)
  );

  cw_cmp_pass u_pass_drop (
      .pass_rail_a  (cmp_rail_a),
      .pass_rail_b_n(cmp_rail_b_n),
      .pass_window_a(cmp_window_a),
      .pass_window_b(cmp_window_b),
      .pass_ok      (cmp_pass_drop)
  );

  assign gate_cmp_armed = cmp_armed & cmp_pass_commit;
  assign gate_cmp_alarm = ~cmp_pass_drop;

  // either copy raises the alarm
  assign cmp_alarm = ~cmp_pass_commit | ~cmp_pass_drop;

  // core 1 in split mode
  generate
    if (CW_HAS_SPLIT != 0) begin : g_core1
      reg core1_irq_ext_q;
      reg core1_irq_timer_q;
      reg core1_irq_soft_q;
      reg core1_debug_req_q;
      reg [CMP_SPLIT_HOLD-1:0] cmp_split_q;
      wire [CORE_IN_W-1:0] core1_in_bus;

      // hart 1 inputs sampled as those of hart 0
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          core1_irq_ext_q <= 1'b0;
          core1_irq_timer_q <= 1'b0;
          core1_irq_soft_q <= 1'b0;
          core1_debug_req_q <= 1'b0;
          cmp_split_q <= {CMP_SPLIT_HOLD{1'b0}};
        end else begin
          core1_irq_ext_q <= core1_irq_ext;
          core1_irq_timer_q <= core1_irq_timer;
          core1_irq_soft_q <= core1_irq_soft;
          core1_debug_req_q <= core1_debug_req;
          cmp_split_q <= {cmp_split_q[CMP_SPLIT_HOLD-2:0], cfg_split};
        end
      end

      // own inputs in the order of the checker copy, without recovery
      assign core1_in_bus = {
        cfg_boot_addr1,
        cfg_debug_addr | CORE1_HALF,
        CORE1_HART_ID,
        1'b1,
        core1_ctl_halt,
        1'b0,
        1'b0,
        core1_imem_req_ready,
        core1_imem_rsp_valid,
        core1_imem_rsp_data,
        core1_imem_rsp_err,
        core1_dmem_req_ready,
        core1_dmem_rsp_valid,
        core1_dmem_rsp_rdata,
        core1_dmem_rsp_err,
        core1_dev_rsp_valid,
        core1_dev_rsp_rdata,
        core1_dev_rsp_err,
        core1_irq_ext_q,
        core1_irq_timer_q,
        core1_irq_soft_q,
        core1_debug_req_q,
        in_mtime_q,
        1'b0,
        1'b0,
        {CW_STEP_W{1'b0}},
        {CW_REPLAY_KIND_W{1'b0}},
        {CW_CAUSE_W{1'b0}},
        1'b0,
        {CW_XLEN{1'b0}},
        1'b0,
        1'b0,
        {CW_ARCH_IDX_W{1'b0}},
        {CW_RESTORE_CODE_W{1'b0}}
      };

      assign check_in_used = cfg_split ? core1_in_bus : check_in_bus;
      assign cmp_split = cfg_split | (|cmp_split_q);

      // the checker's requests are served only in split mode
      assign core1_imem_req_valid = cfg_split & check_imem_req_valid;
      assign core1_imem_req_addr = check_imem_req_addr;
      assign core1_dmem_req_valid = cfg_split & check_dmem_req_valid;
      assign core1_dmem_req_addr = check_dmem_req_addr;
      assign core1_dmem_req_size = check_dmem_req_size;
      assign core1_dmem_req_write = check_dmem_req_write;
      assign core1_dmem_req_amo = check_dmem_req_amo;
      assign core1_dmem_req_wdata = check_dmem_req_wdata;
      assign core1_dev_req_valid = cfg_split & check_dev_req_valid;
      assign core1_dev_req_addr = check_dev_req_addr;
      assign core1_dev_req_size = check_dev_req_size;
      assign core1_dev_req_write = check_dev_req_write;
      assign core1_dev_req_wdata = check_dev_req_wdata;
      assign core1_dev_req_priv = check_dev_req_priv;
    end else begin : g_no_core1
      /* verilator lint_off UNUSEDSIGNAL */
      // without split mode the checker has no inputs of its own
      wire core1_unused = &{
        1'b0,
        cfg_split,
        cfg_boot_addr1,
        core1_ctl_halt,
        core1_irq_ext,
        core1_irq_timer,
        core1_irq_soft,
        core1_debug_req,
        core1_imem_req_ready,
        core1_imem_rsp_valid,
        core1_imem_rsp_data,
        core1_imem_rsp_err,
        core1_dmem_req_ready,
        core1_dmem_rsp_valid,
        core1_dmem_rsp_rdata,
        core1_dmem_rsp_err,
        core1_dev_rsp_valid,
        core1_dev_rsp_rdata,
        core1_dev_rsp_err
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign check_in_used = check_in_bus;
      assign cmp_split = 1'b0;
      assign core1_imem_req_valid = 1'b0;
      assign core1_imem_req_addr = {CW_ADDR_W{1'b0}};
      assign core1_dmem_req_valid = 1'b0;
      assign core1_dmem_req_addr = {CW_ADDR_W{1'b0}};
      assign core1_dmem_req_size = CW_SIZE_B;
      assign core1_dmem_req_write = 1'b0;
      assign core1_dmem_req_amo = CW_AMO_NONE;
      assign core1_dmem_req_wdata = {CW_XLEN{1'b0}};
      assign core1_dev_req_valid = 1'b0;
      assign core1_dev_req_addr = {CW_ADDR_W{1'b0}};
      assign core1_dev_req_size = CW_SIZE_B;
      assign core1_dev_req_write = 1'b0;
      assign core1_dev_req_wdata = {CW_XLEN{1'b0}};
      assign core1_dev_req_priv = 1'b0;
    end
  endgenerate

  // third core in triple-core mode
  generate
    if (HAS_TRIPLE != 0) begin : g_third
      wire third_ctl_tap;

      // third core inputs, the main inputs four cycles late
      wire [CW_ADDR_W-1:0] third_cfg_boot_addr;
      wire [CW_ADDR_W-1:0] third_cfg_debug_addr;
      wire [CW_XLEN-1:0] third_cfg_hart_id;
      wire third_cfg_split;
      wire third_ctl_halt;
      wire third_ctl_flush;
      wire third_ctl_input_hold;
      wire third_imem_req_ready;
      wire third_imem_rsp_valid;
      wire [CW_XLEN-1:0] third_imem_rsp_data;
      wire third_imem_rsp_err;
      wire third_dmem_req_ready;
      wire third_dmem_rsp_valid;
      wire [CW_XLEN-1:0] third_dmem_rsp_rdata;
      wire third_dmem_rsp_err;
      wire third_dev_rsp_valid;
      wire [CW_XLEN-1:0] third_dev_rsp_rdata;
      wire third_dev_rsp_err;
      wire third_irq_ext;
      wire third_irq_timer;
      wire third_irq_soft;
      wire third_debug_req;
      wire [CW_XLEN-1:0] third_mtime;
      wire third_replay_active;
      wire third_replay_event_valid;
      wire [CW_STEP_W-1:0] third_replay_event_step;
      wire [CW_REPLAY_KIND_W-1:0] third_replay_event_kind;
      wire [CW_CAUSE_W-1:0] third_replay_event_cause;
      wire third_replay_read_valid;
      wire [CW_XLEN-1:0] third_replay_read_value;
      wire third_ckpt_req;
      wire third_restore_valid;
      wire [CW_ARCH_IDX_W-1:0] third_restore_index;
      wire [CW_RESTORE_CODE_W-1:0] third_restore_code;
      wire [CW_XLEN-1:0] third_restore_data;
      wire third_restore_single;
      wire third_restore_double;
      wire [CW_TCM_CHECK_W-1:0] third_restore_syndrome;

      // third core outputs
      wire third_imem_req_valid;
      wire [CW_ADDR_W-1:0] third_imem_req_addr;
      wire third_dmem_req_valid;
      wire [CW_ADDR_W-1:0] third_dmem_req_addr;
      wire [CW_SIZE_W-1:0] third_dmem_req_size;
      wire third_dmem_req_write;
      wire [CW_AMO_OP_W-1:0] third_dmem_req_amo;
      wire [CW_XLEN-1:0] third_dmem_req_wdata;
      wire third_dev_req_valid;
      wire [CW_ADDR_W-1:0] third_dev_req_addr;
      wire [CW_SIZE_W-1:0] third_dev_req_size;
      wire third_dev_req_write;
      wire [CW_XLEN-1:0] third_dev_req_wdata;
      wire third_dev_req_priv;
      wire third_ckpt_hold;
      wire third_ckpt_tap_valid;
      wire [CW_TAP_W-1:0] third_ckpt_tap_data;
      wire third_ret_valid;
      wire [CW_XLEN-1:0] third_ret_pc;
      wire [CW_INSN_W-1:0] third_ret_insn;
      wire [CW_STEP_W-1:0] third_ret_step;
      wire [CW_REG_IDX_W-1:0] third_ret_rd;
      wire third_ret_rd_we;
      wire [CW_XLEN-1:0] third_ret_rd_data;
      wire third_ret_input_read;
      wire [CW_TRAP_KIND_W-1:0] third_ret_trap_kind;
      wire [CW_CAUSE_W-1:0] third_ret_trap_cause;
      wire [CW_XLEN-1:0] third_ret_trap_tval;
      wire [CW_XLEN-1:0] third_sig;
      wire [CW_PRIV_W-1:0] third_stat_priv;
      wire third_stat_debug_mode;
      wire third_stat_wfi;
      wire third_stat_idle;
      wire [CW_XLEN-1:0] third_tap_fold;

      assign {
        third_cfg_boot_addr,
        third_cfg_debug_addr,
        third_cfg_hart_id,
        third_cfg_split,
        third_ctl_halt,
        third_ctl_flush,
        third_ctl_input_hold,
        third_imem_req_ready,
        third_imem_rsp_valid,
        third_imem_rsp_data,
        third_imem_rsp_err,
        third_dmem_req_ready,
        third_dmem_rsp_valid,
        third_dmem_rsp_rdata,
        third_dmem_rsp_err,
        third_dev_rsp_valid,
        third_dev_rsp_rdata,
        third_dev_rsp_err,
        third_irq_ext,
        third_irq_timer,
        third_irq_soft,
        third_debug_req,
        third_mtime,
        third_replay_active,
        third_replay_event_valid,
        third_replay_event_step,
        third_replay_event_kind,
        third_replay_event_cause,
        third_replay_read_valid,
        third_replay_read_value,
        third_ckpt_req,
        third_restore_valid,
        third_restore_index,
        third_restore_code
      } = third_in_bus;

      cw_secded_dec #(
          .ADDR_W(CW_ARCH_IDX_W)
      ) u_third_restore_dec (
          .dec_code    (third_restore_code),
          .dec_addr    (third_restore_index),
          .dec_data    (third_restore_data),
          .dec_single  (third_restore_single),
          .dec_double  (third_restore_double),
          .dec_syndrome(third_restore_syndrome)
      );

      assign restore_uncorr_third = third_restore_valid & third_restore_double;

      // freeze and tap act at once, never through the delay
      assign third_ctl_tap = rb_tap_donor & (rb_donor_sel == DONOR_THIRD);
      assign check_ctl_freeze = rb_freeze_check;
      assign check_ctl_tap = rb_tap_donor & (rb_donor_sel != DONOR_THIRD);

      // the third core's requests are never served
      cw_core u_third (
          .clk               (clk),
          .rst_n             (third_rst_n),
          .cfg_boot_addr     (third_cfg_boot_addr),
          .cfg_debug_addr    (third_cfg_debug_addr),
          .cfg_hart_id       (third_cfg_hart_id),
          .cfg_split         (third_cfg_split),
          .ctl_halt          (third_ctl_halt),
          .ctl_flush         (third_ctl_flush),
          .ctl_input_hold    (third_ctl_input_hold),
          .ctl_freeze        (rb_freeze_third),
          .ctl_tap           (third_ctl_tap),
          .imem_req_valid    (third_imem_req_valid),
          .imem_req_addr     (third_imem_req_addr),
          .imem_req_ready    (third_imem_req_ready),
          .imem_rsp_valid    (third_imem_rsp_valid),
          .imem_rsp_data     (third_imem_rsp_data),
          .imem_rsp_err      (third_imem_rsp_err),
          .dmem_req_valid    (third_dmem_req_valid),
          .dmem_req_addr     (third_dmem_req_addr),
          .dmem_req_size     (third_dmem_req_size),
          .dmem_req_write    (third_dmem_req_write),
          .dmem_req_amo      (third_dmem_req_amo),
          .dmem_req_wdata    (third_dmem_req_wdata),
          .dmem_req_ready    (third_dmem_req_ready),
          .dmem_rsp_valid    (third_dmem_rsp_valid),
          .dmem_rsp_rdata    (third_dmem_rsp_rdata),
          .dmem_rsp_err      (third_dmem_rsp_err),
          .dev_req_valid     (third_dev_req_valid),
          .dev_req_addr      (third_dev_req_addr),
          .dev_req_size      (third_dev_req_size),
          .dev_req_write     (third_dev_req_write),
          .dev_req_wdata     (third_dev_req_wdata),
          .dev_req_priv      (third_dev_req_priv),
          .dev_rsp_valid     (third_dev_rsp_valid),
          .dev_rsp_rdata     (third_dev_rsp_rdata),
          .dev_rsp_err       (third_dev_rsp_err),
          .irq_ext           (third_irq_ext),
          .irq_timer         (third_irq_timer),
          .irq_soft          (third_irq_soft),
          .debug_req         (third_debug_req),
          .mtime             (third_mtime),
          .replay_active     (third_replay_active),
          .replay_event_valid(third_replay_event_valid),
          .replay_event_step (third_replay_event_step),
          .replay_event_kind (third_replay_event_kind),
          .replay_event_cause(third_replay_event_cause),
          .replay_read_valid (third_replay_read_valid),
          .replay_read_value (third_replay_read_value),
          .ckpt_req          (third_ckpt_req),
          .ckpt_hold         (third_ckpt_hold),
          .ckpt_tap_valid    (third_ckpt_tap_valid),
          .ckpt_tap_data     (third_ckpt_tap_data),
          .restore_valid     (third_restore_valid),
          .restore_index     (third_restore_index),
          .restore_data      (third_restore_data),
          .ret_valid         (third_ret_valid),
          .ret_pc            (third_ret_pc),
          .ret_insn          (third_ret_insn),
          .ret_step          (third_ret_step),
          .ret_rd            (third_ret_rd),
          .ret_rd_we         (third_ret_rd_we),
          .ret_rd_data       (third_ret_rd_data),
          .ret_input_read    (third_ret_input_read),
          .ret_trap_kind     (third_ret_trap_kind),
          .ret_trap_cause    (third_ret_trap_cause),
          .ret_trap_tval     (third_ret_trap_tval),
          .sig_value         (third_sig),
          .stat_priv         (third_stat_priv),
          .stat_debug_mode   (third_stat_debug_mode),
          .stat_wfi          (third_stat_wfi),
          .stat_idle         (third_stat_idle)
      );

      cw_tap_fold u_third_fold (
          .fold_tap  (third_ckpt_tap_data),
          .fold_value(third_tap_fold)
      );

      // third core outputs for the vote
      assign third_out_bus = {
        third_imem_req_valid,
        third_imem_req_addr,
        third_dmem_req_valid,
        third_dmem_req_addr,
        third_dmem_req_size,
        third_dmem_req_write,
        third_dmem_req_amo,
        third_dmem_req_wdata,
        third_dev_req_valid,
        third_dev_req_addr,
        third_dev_req_size,
        third_dev_req_write,
        third_dev_req_wdata,
        third_dev_req_priv,
        third_ret_valid,
        third_ret_pc,
        third_ret_insn,
        third_ret_step,
        third_ret_rd,
        third_ret_rd_we,
        third_ret_rd_data,
        third_ret_input_read,
        third_ret_trap_kind,
        third_ret_trap_cause,
        third_ret_trap_tval,
        third_sig,
        third_ckpt_hold,
        third_ckpt_tap_valid,
        third_tap_fold,
        third_stat_priv,
        third_stat_debug_mode,
        third_stat_wfi,
        third_stat_idle
      };

      // donor state tap and retire port
      assign donor_tap_valid = (rb_donor_sel == DONOR_THIRD) ? third_ckpt_tap_valid :
          check_ckpt_tap_valid;
      assign donor_tap_data = (rb_donor_sel == DONOR_THIRD) ? third_ckpt_tap_data :
          check_ckpt_tap_data;
      assign donor_ret_valid = (rb_donor_sel == DONOR_THIRD) ? third_ret_valid : check_ret_valid;
      assign donor_ret_step = (rb_donor_sel == DONOR_THIRD) ? third_ret_step : check_ret_step;
      assign donor_ret_rd = (rb_donor_sel == DONOR_THIRD) ? third_ret_rd : check_ret_rd;
      assign donor_ret_rd_we = (rb_donor_sel == DONOR_THIRD) ? third_ret_rd_we : check_ret_rd_we;
      assign donor_ret_rd_data = (rb_donor_sel == DONOR_THIRD) ? third_ret_rd_data :
          check_ret_rd_data;

      assign main_sig_value = main_sig;
      assign check_sig_value = check_sig;
      assign third_sig_value = third_sig;
      assign main_sig_d2 = cmp_main_sig;
      assign main_sig_d4 = main_out_d4[SIG_LSB+:SIG_W];
      assign check_sig_d2 = check_out_d2[SIG_LSB+:SIG_W];

      wire unused_third = &{1'b0, third_restore_single, third_restore_syndrome};
    end else begin : g_no_third
      wire unused_triple = &{
        1'b0,
        cfg_triple,
        rb_freeze_third,
        rb_freeze_check,
        rb_tap_donor,
        rb_donor_sel,
        third_rst_n,
        third_in_bus
      };

      assign restore_uncorr_third = 1'b0;
      assign check_ctl_freeze = 1'b0;
      assign check_ctl_tap = 1'b0;
      assign third_out_bus = {MAIN_OUT_W{1'b0}};
      assign donor_tap_valid = 1'b0;
      assign donor_tap_data = {CW_TAP_W{1'b0}};
      assign donor_ret_valid = 1'b0;
      assign donor_ret_step = {CW_STEP_W{1'b0}};
      assign donor_ret_rd = {CW_REG_IDX_W{1'b0}};
      assign donor_ret_rd_we = 1'b0;
      assign donor_ret_rd_data = {CW_XLEN{1'b0}};
      assign main_sig_value = {CW_XLEN{1'b0}};
      assign check_sig_value = {CW_XLEN{1'b0}};
      assign third_sig_value = {CW_XLEN{1'b0}};
      assign main_sig_d2 = {CW_XLEN{1'b0}};
      assign main_sig_d4 = {CW_XLEN{1'b0}};
      assign check_sig_d2 = {CW_XLEN{1'b0}};
    end
  endgenerate

  // the comparator's own combined alarm is replaced by the two pass checks, and the decoders'
  // corrections and the compared pc and trap value have no consumer
  wire unused_outputs = &{
    1'b0,
    cmp_alarm_unit,
    main_restore_single,
    main_restore_syndrome,
    check_restore_single,
    check_restore_syndrome,
    cmp_ret_pc,
    cmp_ret_trap_tval
  };

endmodule
