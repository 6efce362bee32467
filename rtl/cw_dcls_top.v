module cw_dcls_top (
    clk,
    por_n,
    rst_n,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awqos,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq_ext,
    irq_timer,
    irq_soft,
    debug_req,
    mtime,
    fault_irq,
    err_pin,
    safe_state
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // axi4 master, write address
  output wire [CW_AXI_ID_W-1:0] axi_awid;
  output wire [CW_ADDR_W-1:0] axi_awaddr;
  output wire [CW_AXI_LEN_W-1:0] axi_awlen;
  output wire [CW_AXI_SIZE_W-1:0] axi_awsize;
  output wire [CW_AXI_BURST_W-1:0] axi_awburst;
  output wire axi_awlock;
  output wire [CW_AXI_CACHE_W-1:0] axi_awcache;
  output wire [CW_AXI_PROT_W-1:0] axi_awprot;
  output wire [CW_AXI_QOS_W-1:0] axi_awqos;
  output wire axi_awvalid;
  input wire axi_awready;

  // axi4 master, write data
  output wire [CW_AXI_DATA_W-1:0] axi_wdata;
  output wire [CW_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire axi_wvalid;
  input wire axi_wready;

  // axi4 master, write response
  input wire [CW_AXI_ID_W-1:0] axi_bid;
  input wire [CW_AXI_RESP_W-1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;

  // axi4 master, read address
  output wire [CW_AXI_ID_W-1:0] axi_arid;
  output wire [CW_ADDR_W-1:0] axi_araddr;
  output wire [CW_AXI_LEN_W-1:0] axi_arlen;
  output wire [CW_AXI_SIZE_W-1:0] axi_arsize;
  output wire [CW_AXI_BURST_W-1:0] axi_arburst;
  output wire axi_arlock;
  output wire [CW_AXI_CACHE_W-1:0] axi_arcache;
  output wire [CW_AXI_PROT_W-1:0] axi_arprot;
  output wire [CW_AXI_QOS_W-1:0] axi_arqos;
  output wire axi_arvalid;
  input wire axi_arready;

  // axi4 master, read data
  input wire [CW_AXI_ID_W-1:0] axi_rid;
  input wire [CW_AXI_DATA_W-1:0] axi_rdata;
  input wire [CW_AXI_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;

  // apb slave
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CW_APB_ADDR_W-1:0] apb_paddr;
  input wire [CW_APB_DATA_W-1:0] apb_pwdata;
  input wire [CW_APB_STRB_W-1:0] apb_pstrb;
  input wire [CW_APB_PROT_W-1:0] apb_pprot;
  output wire apb_pready;
  output wire [CW_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // per-hart interrupts and debug request, hart 1 used in split mode
  input wire [CW_HARTS-1:0] irq_ext;
  input wire [CW_HARTS-1:0] irq_timer;
  input wire [CW_HARTS-1:0] irq_soft;
  input wire [CW_HARTS-1:0] debug_req;
  input wire [CW_XLEN-1:0] mtime;

  // safety outputs
  output wire fault_irq;
  output wire err_pin;
  output wire safe_state;

  // the gate's checkpoint hook answers when the compare of its request is due
  localparam GATE_CKPT_DELAY = CW_ALARM_LATENCY - 1;

  // resets
  wire por_rst_n;
  wire func_quiesce;
  // the apb slave and the register block also read the functional reset as a level,
  // to refuse functional accesses while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  wire func_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // main core memory and device ports
  wire main_ctl_halt;
  wire main_imem_req_valid;
  wire [CW_ADDR_W-1:0] main_imem_req_addr;
  wire main_imem_req_ready;
  wire main_imem_rsp_valid;
  wire [CW_XLEN-1:0] main_imem_rsp_data;
  wire main_imem_rsp_err;
  wire main_dmem_req_valid;
  wire [CW_ADDR_W-1:0] main_dmem_req_addr;
  wire [CW_SIZE_W-1:0] main_dmem_req_size;
  wire main_dmem_req_write;
  wire [CW_AMO_OP_W-1:0] main_dmem_req_amo;
  wire [CW_XLEN-1:0] main_dmem_req_wdata;
  wire main_dmem_req_ready;
  wire main_dmem_rsp_valid;
  wire [CW_XLEN-1:0] main_dmem_rsp_rdata;
  wire main_dmem_rsp_err;
  wire main_dev_req_valid;
  wire [CW_ADDR_W-1:0] main_dev_req_addr;
  wire [CW_SIZE_W-1:0] main_dev_req_size;
  wire main_dev_req_write;
  wire [CW_XLEN-1:0] main_dev_req_wdata;
  wire main_dev_req_priv;
  wire main_dev_rsp_valid;
  wire [CW_XLEN-1:0] main_dev_rsp_rdata;
  wire main_dev_rsp_err;

  // core 1 in split mode
  wire core1_ctl_halt;
  wire core1_imem_req_valid;
  wire [CW_ADDR_W-1:0] core1_imem_req_addr;
  wire core1_imem_req_ready;
  wire core1_imem_rsp_valid;
  wire [CW_XLEN-1:0] core1_imem_rsp_data;
  wire core1_imem_rsp_err;
  wire core1_dmem_req_valid;
  wire [CW_ADDR_W-1:0] core1_dmem_req_addr;
  wire [CW_SIZE_W-1:0] core1_dmem_req_size;
  wire core1_dmem_req_write;
  wire [CW_AMO_OP_W-1:0] core1_dmem_req_amo;
  wire [CW_XLEN-1:0] core1_dmem_req_wdata;
  wire core1_dmem_req_ready;
  wire core1_dmem_rsp_valid;
  wire [CW_XLEN-1:0] core1_dmem_rsp_rdata;
  wire core1_dmem_rsp_err;
  wire core1_dev_req_valid;
  wire [CW_ADDR_W-1:0] core1_dev_req_addr;
  wire [CW_SIZE_W-1:0] core1_dev_req_size;
  wire core1_dev_req_write;
  wire [CW_XLEN-1:0] core1_dev_req_wdata;
  wire core1_dev_req_priv;
  wire core1_dev_rsp_valid;
  wire [CW_XLEN-1:0] core1_dev_rsp_rdata;
  wire core1_dev_rsp_err;

  // main core retire port, status and state tap
  wire main_ret_valid;
  wire [CW_STEP_W-1:0] main_ret_step;
  wire main_ret_input_read;
  wire [CW_TRAP_KIND_W-1:0] main_ret_trap_kind;
  wire [CW_CAUSE_W-1:0] main_ret_trap_cause;
  wire main_stat_idle;
  wire main_stat_wfi;
  wire main_ckpt_hold;
  wire main_ckpt_tap_valid;
  wire [CW_TAP_W-1:0] main_ckpt_tap_data;
  wire cmp_ret_valid;
  wire [CW_INSN_W-1:0] cmp_ret_insn;
  wire [CW_STEP_W-1:0] cmp_ret_step;
  wire [CW_REG_IDX_W-1:0] cmp_ret_rd;
  wire cmp_ret_rd_we;
  wire [CW_XLEN-1:0] cmp_ret_rd_data;
  wire cmp_ret_input_read;
  wire [CW_TRAP_KIND_W-1:0] cmp_ret_trap_kind;
  wire [CW_CAUSE_W-1:0] cmp_ret_trap_cause;

  // comparator
  wire cmp_mask;
  wire cmp_alarm;
  wire gate_cmp_armed;
  wire gate_cmp_alarm;
  wire gate_drop_alarm;
  wire cmp_pair_fault;
  wire cmp_selftest_fault;
  wire cmp_selftest_busy;
  wire [CW_REG_DATA_W-1:0] cmp_selftest_status;
  reg cmp_alarm_q;
  wire cmp_alarm_event;

  // tcm
  wire stat_init_done;
  wire tcm_err_corr;
  wire tcm_err_uncorr;
  wire [CW_ADDR_W-1:0] tcm_err_addr;
  wire dtcm_undo_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] dtcm_undo_addr;
  wire [CW_TCM_DATA_W-1:0] dtcm_undo_data;
  wire dtcm_undo_ready;
  wire dtcm_unwind_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] dtcm_unwind_addr;
  wire [CW_TCM_DATA_W-1:0] dtcm_unwind_data;
  wire dtcm_unwind_ready;
  wire win_req_valid;
  wire win_req_ready;
  wire win_req_write;
  wire win_req_tcm;
  wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  wire [CW_APB_DATA_W-1:0] win_req_wdata;
  wire [CW_APB_STRB_W-1:0] win_req_strb;
  wire [CW_INJECT_W-1:0] win_req_inject;
  wire win_rsp_valid;
  wire [CW_APB_DATA_W-1:0] win_rsp_rdata;
  wire win_rsp_err;

  // commit gate
  wire gate_ckpt_req;
  wire gate_ckpt_done;
  wire [CW_CKPT_TAG_W-1:0] gate_ckpt_tag;
  wire gate_ckpt_wait;
  wire gate_dev_parked;
  // a halted core that presents an access the rollback cannot wait for: a device access the
  // gate will not answer, or a dtcm store that finds no free undo entry
  wire core_parked;
  wire gate_rec_retire;
  wire gate_replay_arm;
  wire [CW_CKPT_TAG_W-1:0] gate_replay_tag;
  wire gate_replay_armed;
  wire gate_rsp_wait;
  wire gate_replay_mismatch;
  wire gate_rec_valid;
  wire [CW_CKPT_TAG_W-1:0] gate_rec_tag;
  wire [CW_REC_WORDS-1:0] gate_rec_single;
  wire [CW_REC_WORDS-1:0] gate_rec_double;

  // registers
  wire cfg_run;
  wire cfg_scrub_en;
  wire cfg_split;
  wire cfg_triple;
  wire [CW_ADDR_W-1:0] cfg_boot_addr1;
  wire [CW_ADDR_W-1:0] cfg_boot_addr;
  wire [CW_ADDR_W-1:0] cfg_debug_addr;
  wire [CW_REG_DATA_W-1:0] cfg_ckpt_interval;
  wire [CW_REG_DATA_W-1:0] cfg_scrub_interval;
  wire [CW_REG_DATA_W-1:0] cfg_selftest_period;

  // recovery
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
  wire restore_uncorr_main;
  wire restore_uncorr_check;

  wire stat_rollback;
  wire stat_replay;
  wire stat_ckpt_valid;
  wire stat_ckpt_hold;
  wire stat_recovery_valid;
  wire [CW_REG_DATA_W-1:0] stat_recovery_cycles;
  wire flt_log_corr;
  wire flt_log_uncorr;
  wire flt_recovered;
  wire flt_escalated;
  wire flt_rb_window;
  wire flt_rb_limit;
  wire flt_rb_mismatch;
  wire flt_rb_interrupted;

  // forward recovery in triple-core mode
  wire cmp_third_alarm;
  wire cmp_third_mask;
  wire cmp_vote_main;
  wire cmp_vote_check;
  wire cmp_vote_split;
  wire rb_freeze_third;
  wire rb_freeze_check;
  wire rb_tap_donor;
  wire rb_donor_sel;
  wire donor_tap_valid;
  wire [CW_TAP_W-1:0] donor_tap_data;
  wire donor_ret_valid;
  wire [CW_STEP_W-1:0] donor_ret_step;
  wire [CW_REG_IDX_W-1:0] donor_ret_rd;
  wire donor_ret_rd_we;
  wire [CW_XLEN-1:0] donor_ret_rd_data;
  wire [CW_XLEN-1:0] main_sig_value;
  wire [CW_XLEN-1:0] check_sig_value;
  wire [CW_XLEN-1:0] third_sig_value;
  wire [CW_XLEN-1:0] main_sig_d2;
  wire [CW_XLEN-1:0] main_sig_d4;
  wire [CW_XLEN-1:0] check_sig_d2;
  wire restore_uncorr_third;
  wire stat_forward;
  wire [CW_FORWARD_MINORITY_W-1:0] stat_forward_minority;
  wire [CW_FORWARD_FALLBACK_W-1:0] stat_forward_fallback;
  wire stat_forward_event;
  wire stat_fallback_event;
  wire flt_forward;
  wire flt_alarm_third;

  // resets
  cw_rst_sync u_rst (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .por_rst_n   (por_rst_n),
      .func_quiesce(func_quiesce),
      .func_rst_n  (func_rst_n)
  );

  // the cores stay in boot hold until RUN, and halt in the safe state and for a rollback
  assign main_ctl_halt  = ~cfg_run | safe_state | rb_halt;
  assign core1_ctl_halt = ~cfg_run | safe_state;

  // both cores, their skews, the comparators and the pass checks
  cw_lockstep_pair u_pair (
      .clk                  (clk),
      .rst_n                (func_rst_n),
      .irq_ext              (irq_ext[0]),
      .irq_timer            (irq_timer[0]),
      .irq_soft             (irq_soft[0]),
      .debug_req            (debug_req[0]),
      .mtime                (mtime),
      .cfg_boot_addr        (cfg_boot_addr),
      .cfg_debug_addr       (cfg_debug_addr),
      .cfg_selftest_period  (cfg_selftest_period),
      .ctl_halt             (main_ctl_halt),
      .rb_flush             (rb_flush),
      .rb_input_hold        (rb_input_hold),
      .rb_irq_holdoff       (rb_irq_holdoff),
      .rb_ckpt_req          (rb_ckpt_req),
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
      .main_imem_req_valid  (main_imem_req_valid),
      .main_imem_req_addr   (main_imem_req_addr),
      .main_imem_req_ready  (main_imem_req_ready),
      .main_imem_rsp_valid  (main_imem_rsp_valid),
      .main_imem_rsp_data   (main_imem_rsp_data),
      .main_imem_rsp_err    (main_imem_rsp_err),
      .main_dmem_req_valid  (main_dmem_req_valid),
      .main_dmem_req_addr   (main_dmem_req_addr),
      .main_dmem_req_size   (main_dmem_req_size),
      .main_dmem_req_write  (main_dmem_req_write),
      .main_dmem_req_amo    (main_dmem_req_amo),
      .main_dmem_req_wdata  (main_dmem_req_wdata),
      .main_dmem_req_ready  (main_dmem_req_ready),
      .main_dmem_rsp_valid  (main_dmem_rsp_valid),
      .main_dmem_rsp_rdata  (main_dmem_rsp_rdata),
      .main_dmem_rsp_err    (main_dmem_rsp_err),
      .main_dev_req_valid   (main_dev_req_valid),
      .main_dev_req_addr    (main_dev_req_addr),
      .main_dev_req_size    (main_dev_req_size),
      .main_dev_req_write   (main_dev_req_write),
      .main_dev_req_wdata   (main_dev_req_wdata),
      .main_dev_req_priv    (main_dev_req_priv),
      .main_dev_rsp_valid   (main_dev_rsp_valid),
      .main_dev_rsp_rdata   (main_dev_rsp_rdata),
      .main_dev_rsp_err     (main_dev_rsp_err),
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
      .cmp_mask             (cmp_mask),
      .cmp_alarm            (cmp_alarm),
      .gate_cmp_armed       (gate_cmp_armed),
      .gate_cmp_alarm       (gate_cmp_alarm),
      .cmp_pair_fault       (cmp_pair_fault),
      .cmp_selftest_fault   (cmp_selftest_fault),
      .cmp_selftest_busy    (cmp_selftest_busy),
      .cmp_selftest_status  (cmp_selftest_status),
      .cfg_triple           (cfg_triple),
      .rb_freeze_third      (rb_freeze_third),
      .rb_freeze_check      (rb_freeze_check),
      .rb_tap_donor         (rb_tap_donor),
      .rb_donor_sel         (rb_donor_sel),
      .restore_uncorr_third (restore_uncorr_third),
      .cmp_third_mask       (cmp_third_mask),
      .cmp_third_alarm      (cmp_third_alarm),
      .cmp_vote_main        (cmp_vote_main),
      .cmp_vote_check       (cmp_vote_check),
      .cmp_vote_split       (cmp_vote_split),
      .donor_tap_valid      (donor_tap_valid),
      .donor_tap_data       (donor_tap_data),
      .donor_ret_valid      (donor_ret_valid),
      .donor_ret_step       (donor_ret_step),
      .donor_ret_rd         (donor_ret_rd),
      .donor_ret_rd_we      (donor_ret_rd_we),
      .donor_ret_rd_data    (donor_ret_rd_data),
      .main_sig_value       (main_sig_value),
      .check_sig_value      (check_sig_value),
      .third_sig_value      (third_sig_value),
      .main_sig_d2          (main_sig_d2),
      .main_sig_d4          (main_sig_d4),
      .check_sig_d2         (check_sig_d2),
      .cfg_split            (cfg_split),
      .cfg_boot_addr1       (cfg_boot_addr1),
      .core1_ctl_halt       (core1_ctl_halt),
      .core1_irq_ext        (irq_ext[1]),
      .core1_irq_timer      (irq_timer[1]),
      .core1_irq_soft       (irq_soft[1]),
      .core1_debug_req      (debug_req[1]),
      .core1_imem_req_valid (core1_imem_req_valid),
      .core1_imem_req_addr  (core1_imem_req_addr),
      .core1_imem_req_ready (core1_imem_req_ready),
      .core1_imem_rsp_valid (core1_imem_rsp_valid),
      .core1_imem_rsp_data  (core1_imem_rsp_data),
      .core1_imem_rsp_err   (core1_imem_rsp_err),
      .core1_dmem_req_valid (core1_dmem_req_valid),
      .core1_dmem_req_addr  (core1_dmem_req_addr),
      .core1_dmem_req_size  (core1_dmem_req_size),
      .core1_dmem_req_write (core1_dmem_req_write),
      .core1_dmem_req_amo   (core1_dmem_req_amo),
      .core1_dmem_req_wdata (core1_dmem_req_wdata),
      .core1_dmem_req_ready (core1_dmem_req_ready),
      .core1_dmem_rsp_valid (core1_dmem_rsp_valid),
      .core1_dmem_rsp_rdata (core1_dmem_rsp_rdata),
      .core1_dmem_rsp_err   (core1_dmem_rsp_err),
      .core1_dev_req_valid  (core1_dev_req_valid),
      .core1_dev_req_addr   (core1_dev_req_addr),
      .core1_dev_req_size   (core1_dev_req_size),
      .core1_dev_req_write  (core1_dev_req_write),
      .core1_dev_req_wdata  (core1_dev_req_wdata),
      .core1_dev_req_priv   (core1_dev_req_priv),
      .core1_dev_rsp_valid  (core1_dev_rsp_valid),
      .core1_dev_rsp_rdata  (core1_dev_rsp_rdata),
      .core1_dev_rsp_err    (core1_dev_rsp_err)
  );

  // an alarm that persists over several cycles is one event
  always @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      cmp_alarm_q <= 1'b0;
    end else begin
      cmp_alarm_q <= cmp_alarm;
    end
  end

  assign cmp_alarm_event = cmp_alarm & ~cmp_alarm_q;

  assign core_parked = gate_dev_parked | (main_dmem_req_valid & ~main_dmem_req_ready);

  // keep the alarm drop while the rollback holds the cores, because a device access that reaches
  // the gate after the alarm cycle cannot be compared until the resume unmasks the comparators,
  // and it must be dropped and parked for the flush instead of left waiting
  assign gate_drop_alarm = gate_cmp_alarm | rb_halt;

  // both tcms and their routing
  cw_tcm_pair u_mem (
      .clk                  (clk),
      .rst_n                (func_rst_n),
      .por_rst_n            (por_rst_n),
      .cfg_split            (cfg_split),
      .quiesce              (func_quiesce),
      .init_done            (stat_init_done),
      .fetch_req_valid      (main_imem_req_valid),
      .fetch_req_addr       (main_imem_req_addr),
      .fetch_req_ready      (main_imem_req_ready),
      .fetch_rsp_valid      (main_imem_rsp_valid),
      .fetch_rsp_data       (main_imem_rsp_data),
      .fetch_rsp_err        (main_imem_rsp_err),
      .data_req_valid       (main_dmem_req_valid),
      .data_req_addr        (main_dmem_req_addr),
      .data_req_size        (main_dmem_req_size),
      .data_req_write       (main_dmem_req_write),
      .data_req_amo         (main_dmem_req_amo),
      .data_req_wdata       (main_dmem_req_wdata),
      .data_req_ready       (main_dmem_req_ready),
      .data_rsp_valid       (main_dmem_rsp_valid),
      .data_rsp_rdata       (main_dmem_rsp_rdata),
      .data_rsp_err         (main_dmem_rsp_err),
      .core1_fetch_req_valid(core1_imem_req_valid),
      .core1_fetch_req_addr (core1_imem_req_addr),
      .core1_fetch_req_ready(core1_imem_req_ready),
      .core1_fetch_rsp_valid(core1_imem_rsp_valid),
      .core1_fetch_rsp_data (core1_imem_rsp_data),
      .core1_fetch_rsp_err  (core1_imem_rsp_err),
      .core1_data_req_valid (core1_dmem_req_valid),
      .core1_data_req_addr  (core1_dmem_req_addr),
      .core1_data_req_size  (core1_dmem_req_size),
      .core1_data_req_write (core1_dmem_req_write),
      .core1_data_req_amo   (core1_dmem_req_amo),
      .core1_data_req_wdata (core1_dmem_req_wdata),
      .core1_data_req_ready (core1_dmem_req_ready),
      .core1_data_rsp_valid (core1_dmem_rsp_valid),
      .core1_data_rsp_rdata (core1_dmem_rsp_rdata),
      .core1_data_rsp_err   (core1_dmem_rsp_err),
      .undo_valid           (dtcm_undo_valid),
      .undo_addr            (dtcm_undo_addr),
      .undo_data            (dtcm_undo_data),
      .undo_ready           (dtcm_undo_ready),
      .unwind_valid         (dtcm_unwind_valid),
      .unwind_addr          (dtcm_unwind_addr),
      .unwind_data          (dtcm_unwind_data),
      .unwind_ready         (dtcm_unwind_ready),
      .win_req_valid        (win_req_valid),
      .win_req_ready        (win_req_ready),
      .win_req_write        (win_req_write),
      .win_req_tcm          (win_req_tcm),
      .win_req_addr         (win_req_addr),
      .win_req_wdata        (win_req_wdata),
      .win_req_strb         (win_req_strb),
      .win_req_inject       (win_req_inject),
      .win_rsp_valid        (win_rsp_valid),
      .win_rsp_rdata        (win_rsp_rdata),
      .win_rsp_err          (win_rsp_err),
      .scrub_en             (cfg_scrub_en),
      .scrub_interval       (cfg_scrub_interval),
      .err_corr             (tcm_err_corr),
      .err_uncorr           (tcm_err_uncorr),
      .err_addr             (tcm_err_addr)
  );

  // recovery subsystem, without which an alarm is fatal and the checkpoint hook of the gate is
  // answered as the compare of its request passes
  generate
    if (CW_HAS_ROLLBACK != 0) begin : g_recovery
      cw_recovery #(
          .TRIPLE(CW_HAS_TRIPLE)
      ) u_recovery (
          .clk                  (clk),
          .rst_n                (func_rst_n),
          .por_rst_n            (por_rst_n),
          .func_quiesce         (func_quiesce),
          .cfg_split            (cfg_split),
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
          .undo_valid           (dtcm_undo_valid),
          .undo_addr            (dtcm_undo_addr),
          .undo_data            (dtcm_undo_data),
          .undo_ready           (dtcm_undo_ready),
          .unwind_valid         (dtcm_unwind_valid),
          .unwind_addr          (dtcm_unwind_addr),
          .unwind_data          (dtcm_unwind_data),
          .unwind_ready         (dtcm_unwind_ready),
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
          .flt_rb_interrupted   (flt_rb_interrupted),
          .cfg_triple           (cfg_triple),
          .cmp_third_alarm      (cmp_third_alarm),
          .cmp_third_mask       (cmp_third_mask),
          .cmp_vote_main        (cmp_vote_main),
          .cmp_vote_check       (cmp_vote_check),
          .cmp_vote_split       (cmp_vote_split),
          .rb_freeze_third      (rb_freeze_third),
          .rb_freeze_check      (rb_freeze_check),
          .rb_tap_donor         (rb_tap_donor),
          .rb_donor_sel         (rb_donor_sel),
          .donor_tap_valid      (donor_tap_valid),
          .donor_tap_data       (donor_tap_data),
          .donor_ret_valid      (donor_ret_valid),
          .donor_ret_step       (donor_ret_step),
          .donor_ret_rd         (donor_ret_rd),
          .donor_ret_rd_we      (donor_ret_rd_we),
          .donor_ret_rd_data    (donor_ret_rd_data),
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
    end else begin : g_no_recovery
      cw_skew #(
          .WIDTH(1),
          .DEPTH(GATE_CKPT_DELAY)
      ) u_gate_ckpt (
          .clk     (clk),
          .rst_n   (func_rst_n),
          .skew_in (gate_ckpt_req),
          .skew_out(gate_ckpt_done)
      );

      assign gate_ckpt_tag = {CW_CKPT_TAG_W{1'b0}};
      assign gate_rec_retire = 1'b0;
      assign gate_replay_arm = 1'b0;
      assign gate_replay_tag = {CW_CKPT_TAG_W{1'b0}};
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
      assign dtcm_undo_ready = 1'b1;
      assign dtcm_unwind_valid = 1'b0;
      assign dtcm_unwind_addr = {CW_TCM_WORD_ADDR_W{1'b0}};
      assign dtcm_unwind_data = {CW_TCM_DATA_W{1'b0}};
      assign stat_rollback = 1'b0;
      assign stat_replay = 1'b0;
      assign stat_ckpt_valid = 1'b0;
      assign stat_ckpt_hold = 1'b0;
      assign stat_recovery_valid = 1'b0;
      assign stat_recovery_cycles = {CW_REG_DATA_W{1'b0}};
      assign flt_log_corr = 1'b0;
      assign flt_log_uncorr = 1'b0;
      assign flt_recovered = 1'b0;
      assign flt_escalated = 1'b0;
      assign flt_rb_window = 1'b0;
      assign flt_rb_limit = 1'b0;
      assign flt_rb_mismatch = 1'b0;
      assign flt_rb_interrupted = 1'b0;
      assign cmp_third_mask = 1'b1;
      assign rb_freeze_third = 1'b0;
      assign rb_freeze_check = 1'b0;
      assign rb_tap_donor = 1'b0;
      assign rb_donor_sel = 1'b0;
      assign stat_forward = 1'b0;
      assign stat_forward_minority = CW_MINORITY_NONE;
      assign stat_forward_fallback = CW_FALLBACK_NONE;
      assign stat_forward_event = 1'b0;
      assign stat_fallback_event = 1'b0;
      assign flt_forward = 1'b0;
      assign flt_alarm_third = 1'b0;
    end
  endgenerate

  // commit gate, axi master, apb slave, registers, fault collection and watchdog
  cw_bus_regs u_bus (
      .clk                  (clk),
      .por_rst_n            (por_rst_n),
      .rst_n                (func_rst_n),
      .quiesce              (func_quiesce),
      .axi_awid             (axi_awid),
      .axi_awaddr           (axi_awaddr),
      .axi_awlen            (axi_awlen),
      .axi_awsize           (axi_awsize),
      .axi_awburst          (axi_awburst),
      .axi_awlock           (axi_awlock),
      .axi_awcache          (axi_awcache),
      .axi_awprot           (axi_awprot),
      .axi_awqos            (axi_awqos),
      .axi_awvalid          (axi_awvalid),
      .axi_awready          (axi_awready),
      .axi_wdata            (axi_wdata),
      .axi_wstrb            (axi_wstrb),
      .axi_wlast            (axi_wlast),
      .axi_wvalid           (axi_wvalid),
      .axi_wready           (axi_wready),
      .axi_bid              (axi_bid),
      .axi_bresp            (axi_bresp),
      .axi_bvalid           (axi_bvalid),
      .axi_bready           (axi_bready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arlock           (axi_arlock),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_arqos            (axi_arqos),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_pready           (apb_pready),
      .apb_prdata           (apb_prdata),
      .apb_pslverr          (apb_pslverr),
      .fault_irq            (fault_irq),
      .err_pin              (err_pin),
      .safe_state           (safe_state),
      .dev_req_valid        (main_dev_req_valid),
      .dev_req_addr         (main_dev_req_addr),
      .dev_req_size         (main_dev_req_size),
      .dev_req_write        (main_dev_req_write),
      .dev_req_wdata        (main_dev_req_wdata),
      .dev_req_priv         (main_dev_req_priv),
      .dev_rsp_valid        (main_dev_rsp_valid),
      .dev_rsp_rdata        (main_dev_rsp_rdata),
      .dev_rsp_err          (main_dev_rsp_err),
      .core1_dev_req_valid  (core1_dev_req_valid),
      .core1_dev_req_addr   (core1_dev_req_addr),
      .core1_dev_req_size   (core1_dev_req_size),
      .core1_dev_req_write  (core1_dev_req_write),
      .core1_dev_req_wdata  (core1_dev_req_wdata),
      .core1_dev_req_priv   (core1_dev_req_priv),
      .core1_dev_rsp_valid  (core1_dev_rsp_valid),
      .core1_dev_rsp_rdata  (core1_dev_rsp_rdata),
      .core1_dev_rsp_err    (core1_dev_rsp_err),
      .cmp_armed            (gate_cmp_armed),
      .cmp_alarm            (gate_drop_alarm),
      .gate_ckpt_req        (gate_ckpt_req),
      .gate_ckpt_done       (gate_ckpt_done),
      .gate_ckpt_tag        (gate_ckpt_tag),
      .gate_ckpt_wait       (gate_ckpt_wait),
      .gate_rsp_wait        (gate_rsp_wait),
      .gate_dev_parked      (gate_dev_parked),
      .gate_rec_retire      (gate_rec_retire),
      .gate_replay_arm      (gate_replay_arm),
      .gate_replay_tag      (gate_replay_tag),
      .gate_replay_armed    (gate_replay_armed),
      .gate_replay_mismatch (gate_replay_mismatch),
      .gate_rec_valid       (gate_rec_valid),
      .gate_rec_tag         (gate_rec_tag),
      .gate_rec_single      (gate_rec_single),
      .gate_rec_double      (gate_rec_double),
      .win_req_valid        (win_req_valid),
      .win_req_ready        (win_req_ready),
      .win_req_write        (win_req_write),
      .win_req_tcm          (win_req_tcm),
      .win_req_addr         (win_req_addr),
      .win_req_wdata        (win_req_wdata),
      .win_req_strb         (win_req_strb),
      .win_req_inject       (win_req_inject),
      .win_rsp_valid        (win_rsp_valid),
      .win_rsp_rdata        (win_rsp_rdata),
      .win_rsp_err          (win_rsp_err),
      .stat_init_done       (stat_init_done),
      .stat_rollback        (stat_rollback),
      .stat_replay          (stat_replay),
      .stat_ckpt_valid      (stat_ckpt_valid),
      .stat_ckpt_hold       (stat_ckpt_hold),
      .stat_recovery_valid  (stat_recovery_valid),
      .stat_recovery_cycles (stat_recovery_cycles),
      .stat_selftest_busy   (cmp_selftest_busy),
      .stat_selftest_status (cmp_selftest_status),
      .stat_forward         (stat_forward),
      .stat_forward_event   (stat_forward_event),
      .stat_forward_minority(stat_forward_minority),
      .stat_fallback_event  (stat_fallback_event),
      .stat_forward_fallback(stat_forward_fallback),
      .cfg_run              (cfg_run),
      .cfg_scrub_en         (cfg_scrub_en),
      .cfg_split            (cfg_split),
      .cfg_triple           (cfg_triple),
      .cfg_boot_addr        (cfg_boot_addr),
      .cfg_boot_addr1       (cfg_boot_addr1),
      .cfg_debug_addr       (cfg_debug_addr),
      .cfg_ckpt_interval    (cfg_ckpt_interval),
      .cfg_scrub_interval   (cfg_scrub_interval),
      .cfg_selftest_period  (cfg_selftest_period),
      .src_tcm_corr         (tcm_err_corr),
      .src_tcm_uncorr       (tcm_err_uncorr),
      .src_tcm_addr         (tcm_err_addr),
      .src_alarm            (cmp_alarm_event),
      .src_cmp_pair         (cmp_pair_fault),
      .src_selftest         (cmp_selftest_fault),
      .src_log_corr         (flt_log_corr),
      .src_log_uncorr       (flt_log_uncorr),
      .src_recovered        (flt_recovered),
      .src_escalated        (flt_escalated),
      .src_rb_window        (flt_rb_window),
      .src_rb_limit         (flt_rb_limit),
      .src_rb_mismatch      (flt_rb_mismatch),
      .src_rb_interrupted   (flt_rb_interrupted),
      .flt_alarm_third      (flt_alarm_third),
      .flt_forward          (flt_forward)
  );

  // in a build without the rollback path the recovery taps have no consumer
  wire unused_recovery = &{
    1'b0,
    cfg_split,
    cfg_triple,
    cfg_ckpt_interval,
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
    restore_uncorr_main,
    restore_uncorr_check,
    gate_ckpt_wait,
    core_parked,
    gate_replay_armed,
    gate_rsp_wait,
    gate_replay_mismatch,
    gate_rec_valid,
    gate_rec_tag,
    gate_rec_single,
    gate_rec_double,
    dtcm_undo_valid,
    dtcm_undo_addr,
    dtcm_undo_data,
    dtcm_unwind_ready,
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
    restore_uncorr_third
  };

endmodule
