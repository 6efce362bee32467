module cw_bus_regs (
    clk,
    por_rst_n,
    rst_n,
    quiesce,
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
    fault_irq,
    err_pin,
    safe_state,
    dev_req_valid,
    dev_req_addr,
    dev_req_size,
    dev_req_write,
    dev_req_wdata,
    dev_req_priv,
    dev_rsp_valid,
    dev_rsp_rdata,
    dev_rsp_err,
    core1_dev_req_valid,
    core1_dev_req_addr,
    core1_dev_req_size,
    core1_dev_req_write,
    core1_dev_req_wdata,
    core1_dev_req_priv,
    core1_dev_rsp_valid,
    core1_dev_rsp_rdata,
    core1_dev_rsp_err,
    cmp_armed,
    cmp_alarm,
    gate_ckpt_req,
    gate_ckpt_done,
    gate_ckpt_tag,
    gate_ckpt_wait,
    gate_rsp_wait,
    gate_dev_parked,
    gate_rec_retire,
    gate_replay_arm,
    gate_replay_tag,
    gate_replay_armed,
    gate_replay_mismatch,
    gate_rec_valid,
    gate_rec_tag,
    gate_rec_single,
    gate_rec_double,
    win_req_valid,
    win_req_ready,
    win_req_write,
    win_req_tcm,
    win_req_addr,
    win_req_wdata,
    win_req_strb,
    win_req_inject,
    win_rsp_valid,
    win_rsp_rdata,
    win_rsp_err,
    stat_init_done,
    stat_rollback,
    stat_replay,
    stat_ckpt_valid,
    stat_ckpt_hold,
    stat_recovery_valid,
    stat_recovery_cycles,
    stat_selftest_busy,
    stat_selftest_status,
    stat_forward,
    stat_forward_event,
    stat_forward_minority,
    stat_fallback_event,
    stat_forward_fallback,
    cfg_run,
    cfg_scrub_en,
    cfg_split,
    cfg_triple,
    cfg_boot_addr,
    cfg_boot_addr1,
    cfg_debug_addr,
    cfg_ckpt_interval,
    cfg_scrub_interval,
    cfg_selftest_period,
    src_tcm_corr,
    src_tcm_uncorr,
    src_tcm_addr,
    src_alarm,
    src_cmp_pair,
    src_selftest,
    src_log_corr,
    src_log_uncorr,
    src_recovered,
    src_escalated,
    src_rb_window,
    src_rb_limit,
    src_rb_mismatch,
    src_rb_interrupted,
    flt_alarm_third,
    flt_forward
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  input wire clk;
  input wire por_rst_n;
  // the apb slave and the register block also read the functional reset as a level,
  // to refuse functional accesses while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire quiesce;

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

  // safety outputs
  output wire fault_irq;
  output wire err_pin;
  output wire safe_state;

  // main core device port
  input wire dev_req_valid;
  input wire [CW_ADDR_W-1:0] dev_req_addr;
  input wire [CW_SIZE_W-1:0] dev_req_size;
  input wire dev_req_write;
  input wire [CW_XLEN-1:0] dev_req_wdata;
  input wire dev_req_priv;
  output wire dev_rsp_valid;
  output wire [CW_XLEN-1:0] dev_rsp_rdata;
  output wire dev_rsp_err;

  // core 1 device port, split mode
  input wire core1_dev_req_valid;
  input wire [CW_ADDR_W-1:0] core1_dev_req_addr;
  input wire [CW_SIZE_W-1:0] core1_dev_req_size;
  input wire core1_dev_req_write;
  input wire [CW_XLEN-1:0] core1_dev_req_wdata;
  input wire core1_dev_req_priv;
  output wire core1_dev_rsp_valid;
  output wire [CW_XLEN-1:0] core1_dev_rsp_rdata;
  output wire core1_dev_rsp_err;

  // compare result, one copy for the commit and one for the drop
  input wire cmp_armed;
  input wire cmp_alarm;

  // checkpoint hook and gate record
  output wire gate_ckpt_req;
  input wire gate_ckpt_done;
  input wire [CW_CKPT_TAG_W-1:0] gate_ckpt_tag;
  output wire gate_ckpt_wait;
  output wire gate_rsp_wait;
  output wire gate_dev_parked;
  input wire gate_rec_retire;
  input wire gate_replay_arm;
  input wire [CW_CKPT_TAG_W-1:0] gate_replay_tag;
  output wire gate_replay_armed;
  output wire gate_replay_mismatch;
  output wire gate_rec_valid;
  output wire [CW_CKPT_TAG_W-1:0] gate_rec_tag;
  output wire [CW_REC_WORDS-1:0] gate_rec_single;
  output wire [CW_REC_WORDS-1:0] gate_rec_double;

  // tcm window
  output wire win_req_valid;
  input wire win_req_ready;
  output wire win_req_write;
  output wire win_req_tcm;
  output wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  output wire [CW_APB_DATA_W-1:0] win_req_wdata;
  output wire [CW_APB_STRB_W-1:0] win_req_strb;
  output wire [CW_INJECT_W-1:0] win_req_inject;
  input wire win_rsp_valid;
  input wire [CW_APB_DATA_W-1:0] win_rsp_rdata;
  input wire win_rsp_err;

  // status shown in the registers
  input wire stat_init_done;
  input wire stat_rollback;
  input wire stat_replay;
  input wire stat_ckpt_valid;
  input wire stat_ckpt_hold;
  input wire stat_recovery_valid;
  input wire [CW_REG_DATA_W-1:0] stat_recovery_cycles;
  input wire stat_selftest_busy;
  input wire [CW_REG_DATA_W-1:0] stat_selftest_status;
  input wire stat_forward;
  input wire stat_forward_event;
  input wire [CW_FORWARD_MINORITY_W-1:0] stat_forward_minority;
  input wire stat_fallback_event;
  input wire [CW_FORWARD_FALLBACK_W-1:0] stat_forward_fallback;

  // configuration
  output wire cfg_run;
  output wire cfg_scrub_en;
  output wire cfg_split;
  output wire cfg_triple;
  output wire [CW_ADDR_W-1:0] cfg_boot_addr;
  output wire [CW_ADDR_W-1:0] cfg_boot_addr1;
  output wire [CW_ADDR_W-1:0] cfg_debug_addr;
  output wire [CW_REG_DATA_W-1:0] cfg_ckpt_interval;
  output wire [CW_REG_DATA_W-1:0] cfg_scrub_interval;
  output wire [CW_REG_DATA_W-1:0] cfg_selftest_period;

  // fault sources, functional domain except the interrupted rollback
  input wire src_tcm_corr;
  input wire src_tcm_uncorr;
  input wire [CW_ADDR_W-1:0] src_tcm_addr;
  input wire src_alarm;
  input wire src_cmp_pair;
  input wire src_selftest;
  input wire src_log_corr;
  input wire src_log_uncorr;
  input wire src_recovered;
  input wire src_escalated;
  input wire src_rb_window;
  input wire src_rb_limit;
  input wire src_rb_mismatch;
  input wire src_rb_interrupted;
  input wire flt_alarm_third;
  input wire flt_forward;

  // commit gate
  wire gate_rec_done;
  wire [CW_ADDR_W-1:0] gate_rec_addr;
  wire [CW_SIZE_W-1:0] gate_rec_size;
  wire gate_rec_write;
  wire [CW_XLEN-1:0] gate_rec_wdata;
  wire gate_rec_priv;
  wire [CW_XLEN-1:0] gate_rec_rdata;
  wire gate_rec_err;
  wire gate_reg_req_valid;
  wire gate_reg_req_ready;
  wire [CW_REG_OFFSET_W-1:0] gate_reg_req_addr;
  wire gate_reg_req_write;
  wire [CW_REG_DATA_W-1:0] gate_reg_req_wdata;
  wire gate_reg_rsp_valid;
  wire [CW_REG_DATA_W-1:0] gate_reg_rsp_rdata;
  wire gate_reg_rsp_err;
  wire gate_mst_req_valid;
  wire gate_mst_req_ready;
  wire [CW_ADDR_W-1:0] gate_mst_req_addr;
  wire [CW_SIZE_W-1:0] gate_mst_req_size;
  wire gate_mst_req_write;
  wire [CW_XLEN-1:0] gate_mst_req_wdata;
  wire gate_mst_req_priv;
  wire gate_mst_req_blocked;
  wire gate_mst_stale;
  wire gate_mst_rsp_valid;
  wire [CW_XLEN-1:0] gate_mst_rsp_rdata;
  wire gate_mst_rsp_err;
  wire gate_timeout;
  wire [CW_ADDR_W-1:0] gate_timeout_addr;

  // second gate, core 1 in split mode
  wire gate1_reg_req_valid;
  wire gate1_reg_req_ready;
  wire [CW_REG_OFFSET_W-1:0] gate1_reg_req_addr;
  wire gate1_reg_req_write;
  wire [CW_REG_DATA_W-1:0] gate1_reg_req_wdata;
  wire gate1_reg_rsp_valid;
  wire [CW_REG_DATA_W-1:0] gate1_reg_rsp_rdata;
  wire gate1_reg_rsp_err;
  wire gate1_mst_req_valid;
  wire gate1_mst_req_ready;
  wire [CW_ADDR_W-1:0] gate1_mst_req_addr;
  wire [CW_SIZE_W-1:0] gate1_mst_req_size;
  wire gate1_mst_req_write;
  wire [CW_XLEN-1:0] gate1_mst_req_wdata;
  wire gate1_mst_req_priv;
  wire gate1_mst_req_blocked;
  wire gate1_mst_stale;
  wire gate1_mst_rsp_valid;
  wire [CW_XLEN-1:0] gate1_mst_rsp_rdata;
  wire gate1_mst_rsp_err;
  wire gate1_timeout;
  wire [CW_ADDR_W-1:0] gate1_timeout_addr;

  // axi master
  wire mst_fault_err;
  wire [CW_ADDR_W-1:0] mst_fault_addr;

  // apb slave and window
  wire apb_reg_valid;
  wire apb_reg_write;
  wire [CW_REG_OFFSET_W-1:0] apb_reg_addr;
  wire [CW_APB_DATA_W-1:0] apb_reg_wdata;
  wire [CW_APB_STRB_W-1:0] apb_reg_strb;
  wire [CW_APB_DATA_W-1:0] apb_reg_rdata;
  wire apb_reg_err;
  wire win_inject_clear;

  // register block
  wire cfg_locked;
  wire [CW_REG_DATA_W-1:0] cfg_bus_timeout;
  wire cfg_wdg_en;
  wire [CW_REG_DATA_W-1:0] cfg_wdg_min;
  wire [CW_REG_DATA_W-1:0] cfg_wdg_max;
  wire [CW_REG_DATA_W-1:0] cfg_react_timeout;
  wire [CW_REG_DATA_W-1:0] cfg_errpin_period;
  wire [CW_IRQ_EN_W-1:0] cfg_irq_en;
  wire [CW_INJECT_W-1:0] cfg_ecc_inject;

  // fault collection and watchdog
  wire [CW_FAULT_SRC_W-1:0] flt_src;
  wire [CW_FAULT_SRC_W-1:0] flt_src_func;
  wire [CW_ADDR_W-1:0] flt_src_bus_addr;
  wire [CW_FAULT_SRC_W-1:0] flt_status;
  wire [CW_FAULT_SRC_W-1:0] flt_first;
  wire [CW_REG_DATA_W-1:0] flt_alarm_count;
  wire [CW_REG_DATA_W-1:0] flt_rollback_count;
  wire [CW_REG_DATA_W-1:0] flt_corr_count;
  wire [CW_ADDR_W-1:0] flt_ecc_addr;
  wire [CW_ADDR_W-1:0] flt_bus_addr;
  wire [CW_FAULT_SRC_W-1:0] flt_clear;
  wire flt_ack;
  wire flt_safe_req;
  wire flt_halt;
  wire flt_quiesce;
  wire flt_safe_state;
  wire wdg_kick;
  wire wdg_fault;
  wire wdg_safe;

  // commit gate response wait
  wire gate_wait_split;
  wire gate_wait_due;
  wire gate_ckpt_taken;
  wire gate_rsp_busy;
  wire gate_wait_passed;

  cw_gate #(
      .TAG_W(CW_CKPT_TAG_W)
  ) u_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_bus_timeout     (cfg_bus_timeout),
      .cfg_split           (cfg_split),
      .cmp_armed           (cmp_armed),
      .cmp_alarm           (cmp_alarm),
      .gate_drop           (safe_state),
      .dev_req_valid       (dev_req_valid),
      .dev_req_addr        (dev_req_addr),
      .dev_req_size        (dev_req_size),
      .dev_req_write       (dev_req_write),
      .dev_req_wdata       (dev_req_wdata),
      .dev_req_priv        (dev_req_priv),
      .dev_rsp_valid       (dev_rsp_valid),
      .dev_rsp_rdata       (dev_rsp_rdata),
      .dev_rsp_err         (dev_rsp_err),
      .gate_ckpt_req       (gate_ckpt_req),
      .gate_ckpt_done      (gate_ckpt_done),
      .gate_ckpt_tag       (gate_ckpt_tag),
      .gate_replay_arm     (gate_replay_arm),
      .gate_replay_tag     (gate_replay_tag),
      .gate_replay_armed   (gate_replay_armed),
      .gate_replay_mismatch(gate_replay_mismatch),
      .gate_ckpt_wait      (gate_ckpt_wait),
      .gate_wait_split     (gate_wait_split),
      .gate_wait_due       (gate_wait_due),
      .gate_ckpt_taken     (gate_ckpt_taken),
      .gate_rsp_busy       (gate_rsp_busy),
      .gate_dev_parked     (gate_dev_parked),
      .gate_rec_retire     (gate_rec_retire),
      .rec_valid           (gate_rec_valid),
      .rec_done            (gate_rec_done),
      .rec_addr            (gate_rec_addr),
      .rec_size            (gate_rec_size),
      .rec_write           (gate_rec_write),
      .rec_wdata           (gate_rec_wdata),
      .rec_priv            (gate_rec_priv),
      .rec_rdata           (gate_rec_rdata),
      .rec_err             (gate_rec_err),
      .rec_tag             (gate_rec_tag),
      .rec_single          (gate_rec_single),
      .rec_double          (gate_rec_double),
      .reg_req_valid       (gate_reg_req_valid),
      .reg_req_ready       (gate_reg_req_ready),
      .reg_req_addr        (gate_reg_req_addr),
      .reg_req_write       (gate_reg_req_write),
      .reg_req_wdata       (gate_reg_req_wdata),
      .reg_rsp_valid       (gate_reg_rsp_valid),
      .reg_rsp_rdata       (gate_reg_rsp_rdata),
      .reg_rsp_err         (gate_reg_rsp_err),
      .mst_req_valid       (gate_mst_req_valid),
      .mst_req_ready       (gate_mst_req_ready),
      .mst_req_addr        (gate_mst_req_addr),
      .mst_req_size        (gate_mst_req_size),
      .mst_req_write       (gate_mst_req_write),
      .mst_req_wdata       (gate_mst_req_wdata),
      .mst_req_priv        (gate_mst_req_priv),
      .mst_req_blocked     (gate_mst_req_blocked),
      .mst_stale           (gate_mst_stale),
      .mst_rsp_valid       (gate_mst_rsp_valid),
      .mst_rsp_rdata       (gate_mst_rsp_rdata),
      .mst_rsp_err         (gate_mst_rsp_err),
      .gate_timeout        (gate_timeout),
      .gate_timeout_addr   (gate_timeout_addr)
  );

  // The gate gives the registered terms of its response wait, and the live inputs are applied
  // here, so that the checkpoint done and the alarm do not pass through the gate to the
  // rollback controller.
  assign gate_wait_passed = (gate_wait_split || (gate_wait_due && cmp_armed)) &&
      !(safe_state || (!cfg_split && cmp_alarm)) && (gate_ckpt_taken || gate_ckpt_done);
  assign gate_rsp_wait = dev_req_valid && (gate_wait_passed || gate_rsp_busy);

  // core 1 has its own gate in split mode, which never waits for a compare and is never
  // recorded, so its checkpoint hook answers at once
  generate
    if (CW_HAS_SPLIT != 0) begin : g_gate1
      wire gate1_ckpt_req;
      /* verilator lint_off UNUSEDSIGNAL */
      // no recovery unit follows core 1
      wire gate1_ckpt_wait;
      wire gate1_wait_split;
      wire gate1_wait_due;
      wire gate1_ckpt_taken;
      wire gate1_rsp_busy;
      wire gate1_dev_parked;
      wire gate1_replay_armed;
      wire gate1_replay_mismatch;
      wire gate1_rec_valid;
      wire gate1_rec_done;
      wire [CW_ADDR_W-1:0] gate1_rec_addr;
      wire [CW_SIZE_W-1:0] gate1_rec_size;
      wire gate1_rec_write;
      wire [CW_XLEN-1:0] gate1_rec_wdata;
      wire gate1_rec_priv;
      wire [CW_XLEN-1:0] gate1_rec_rdata;
      wire gate1_rec_err;
      wire [CW_CKPT_TAG_W-1:0] gate1_rec_tag;
      wire [CW_REC_WORDS-1:0] gate1_rec_single;
      wire [CW_REC_WORDS-1:0] gate1_rec_double;
      /* verilator lint_on UNUSEDSIGNAL */

      cw_gate #(
          .TAG_W(CW_CKPT_TAG_W)
      ) u_gate1 (
          .clk                 (clk),
          .rst_n               (rst_n),
          .cfg_bus_timeout     (cfg_bus_timeout),
          .cfg_split           (cfg_split),
          .cmp_armed           (1'b0),
          .cmp_alarm           (1'b0),
          .gate_drop           (safe_state),
          .dev_req_valid       (core1_dev_req_valid),
          .dev_req_addr        (core1_dev_req_addr),
          .dev_req_size        (core1_dev_req_size),
          .dev_req_write       (core1_dev_req_write),
          .dev_req_wdata       (core1_dev_req_wdata),
          .dev_req_priv        (core1_dev_req_priv),
          .dev_rsp_valid       (core1_dev_rsp_valid),
          .dev_rsp_rdata       (core1_dev_rsp_rdata),
          .dev_rsp_err         (core1_dev_rsp_err),
          .gate_ckpt_req       (gate1_ckpt_req),
          .gate_ckpt_done      (gate1_ckpt_req),
          .gate_ckpt_tag       ({CW_CKPT_TAG_W{1'b0}}),
          .gate_replay_arm     (1'b0),
          .gate_replay_tag     ({CW_CKPT_TAG_W{1'b0}}),
          .gate_replay_armed   (gate1_replay_armed),
          .gate_replay_mismatch(gate1_replay_mismatch),
          .gate_ckpt_wait      (gate1_ckpt_wait),
          .gate_wait_split     (gate1_wait_split),
          .gate_wait_due       (gate1_wait_due),
          .gate_ckpt_taken     (gate1_ckpt_taken),
          .gate_rsp_busy       (gate1_rsp_busy),
          .gate_dev_parked     (gate1_dev_parked),
          .gate_rec_retire     (1'b0),
          .rec_valid           (gate1_rec_valid),
          .rec_done            (gate1_rec_done),
          .rec_addr            (gate1_rec_addr),
          .rec_size            (gate1_rec_size),
          .rec_write           (gate1_rec_write),
          .rec_wdata           (gate1_rec_wdata),
          .rec_priv            (gate1_rec_priv),
          .rec_rdata           (gate1_rec_rdata),
          .rec_err             (gate1_rec_err),
          .rec_tag             (gate1_rec_tag),
          .rec_single          (gate1_rec_single),
          .rec_double          (gate1_rec_double),
          .reg_req_valid       (gate1_reg_req_valid),
          .reg_req_ready       (gate1_reg_req_ready),
          .reg_req_addr        (gate1_reg_req_addr),
          .reg_req_write       (gate1_reg_req_write),
          .reg_req_wdata       (gate1_reg_req_wdata),
          .reg_rsp_valid       (gate1_reg_rsp_valid),
          .reg_rsp_rdata       (gate1_reg_rsp_rdata),
          .reg_rsp_err         (gate1_reg_rsp_err),
          .mst_req_valid       (gate1_mst_req_valid),
          .mst_req_ready       (gate1_mst_req_ready),
          .mst_req_addr        (gate1_mst_req_addr),
          .mst_req_size        (gate1_mst_req_size),
          .mst_req_write       (gate1_mst_req_write),
          .mst_req_wdata       (gate1_mst_req_wdata),
          .mst_req_priv        (gate1_mst_req_priv),
          .mst_req_blocked     (gate1_mst_req_blocked),
          .mst_stale           (gate1_mst_stale),
          .mst_rsp_valid       (gate1_mst_rsp_valid),
          .mst_rsp_rdata       (gate1_mst_rsp_rdata),
          .mst_rsp_err         (gate1_mst_rsp_err),
          .gate_timeout        (gate1_timeout),
          .gate_timeout_addr   (gate1_timeout_addr)
      );
    end else begin : g_no_gate1
      /* verilator lint_off UNUSEDSIGNAL */
      // without split mode core 1 has no device port, and port 1 of the master and the register
      // block is never requested
      wire core1_unused = &{
        1'b0,
        core1_dev_req_valid,
        core1_dev_req_addr,
        core1_dev_req_size,
        core1_dev_req_write,
        core1_dev_req_wdata,
        core1_dev_req_priv,
        gate1_reg_req_ready,
        gate1_reg_rsp_valid,
        gate1_reg_rsp_rdata,
        gate1_reg_rsp_err,
        gate1_mst_req_ready,
        gate1_mst_req_blocked,
        gate1_mst_rsp_valid,
        gate1_mst_rsp_rdata,
        gate1_mst_rsp_err
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign core1_dev_rsp_valid = 1'b0;
      assign core1_dev_rsp_rdata = {CW_XLEN{1'b0}};
      assign core1_dev_rsp_err = 1'b0;
      assign gate1_reg_req_valid = 1'b0;
      assign gate1_reg_req_addr = {CW_REG_OFFSET_W{1'b0}};
      assign gate1_reg_req_write = 1'b0;
      assign gate1_reg_req_wdata = {CW_REG_DATA_W{1'b0}};
      assign gate1_mst_req_valid = 1'b0;
      assign gate1_mst_req_addr = {CW_ADDR_W{1'b0}};
      assign gate1_mst_req_size = CW_SIZE_B;
      assign gate1_mst_req_write = 1'b0;
      assign gate1_mst_req_wdata = {CW_XLEN{1'b0}};
      assign gate1_mst_req_priv = 1'b0;
      assign gate1_mst_stale = 1'b0;
      assign gate1_timeout = 1'b0;
      assign gate1_timeout_addr = {CW_ADDR_W{1'b0}};
    end
  endgenerate

  cw_axi_master u_axi (
      .clk             (clk),
      .rst_n           (rst_n),
      .mst_quiesce     (safe_state),
      .mst0_req_valid  (gate_mst_req_valid),
      .mst0_req_ready  (gate_mst_req_ready),
      .mst0_req_addr   (gate_mst_req_addr),
      .mst0_req_size   (gate_mst_req_size),
      .mst0_req_write  (gate_mst_req_write),
      .mst0_req_wdata  (gate_mst_req_wdata),
      .mst0_req_priv   (gate_mst_req_priv),
      .mst0_req_blocked(gate_mst_req_blocked),
      .mst0_stale      (gate_mst_stale),
      .mst0_rsp_valid  (gate_mst_rsp_valid),
      .mst0_rsp_rdata  (gate_mst_rsp_rdata),
      .mst0_rsp_err    (gate_mst_rsp_err),
      .mst1_req_valid  (gate1_mst_req_valid),
      .mst1_req_ready  (gate1_mst_req_ready),
      .mst1_req_addr   (gate1_mst_req_addr),
      .mst1_req_size   (gate1_mst_req_size),
      .mst1_req_write  (gate1_mst_req_write),
      .mst1_req_wdata  (gate1_mst_req_wdata),
      .mst1_req_priv   (gate1_mst_req_priv),
      .mst1_req_blocked(gate1_mst_req_blocked),
      .mst1_stale      (gate1_mst_stale),
      .mst1_rsp_valid  (gate1_mst_rsp_valid),
      .mst1_rsp_rdata  (gate1_mst_rsp_rdata),
      .mst1_rsp_err    (gate1_mst_rsp_err),
      .mst_fault_err   (mst_fault_err),
      .mst_fault_addr  (mst_fault_addr),
      .axi_awid        (axi_awid),
      .axi_awaddr      (axi_awaddr),
      .axi_awlen       (axi_awlen),
      .axi_awsize      (axi_awsize),
      .axi_awburst     (axi_awburst),
      .axi_awlock      (axi_awlock),
      .axi_awcache     (axi_awcache),
      .axi_awprot      (axi_awprot),
      .axi_awqos       (axi_awqos),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (axi_awready),
      .axi_wdata       (axi_wdata),
      .axi_wstrb       (axi_wstrb),
      .axi_wlast       (axi_wlast),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (axi_wready),
      .axi_bid         (axi_bid),
      .axi_bresp       (axi_bresp),
      .axi_bvalid      (axi_bvalid),
      .axi_bready      (axi_bready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_arlock      (axi_arlock),
      .axi_arcache     (axi_arcache),
      .axi_arprot      (axi_arprot),
      .axi_arqos       (axi_arqos),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready)
  );

  cw_apb_slave u_apb (
      .clk             (clk),
      .por_n           (por_rst_n),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_pready      (apb_pready),
      .apb_prdata      (apb_prdata),
      .apb_pslverr     (apb_pslverr),
      .apb_reg_valid   (apb_reg_valid),
      .apb_reg_write   (apb_reg_write),
      .apb_reg_addr    (apb_reg_addr),
      .apb_reg_wdata   (apb_reg_wdata),
      .apb_reg_strb    (apb_reg_strb),
      .apb_reg_rdata   (apb_reg_rdata),
      .apb_reg_err     (apb_reg_err),
      .cfg_run         (cfg_run),
      .cfg_ecc_inject  (cfg_ecc_inject),
      .stat_init_done  (stat_init_done),
      .win_inject_clear(win_inject_clear),
      .win_req_valid   (win_req_valid),
      .win_req_ready   (win_req_ready),
      .win_req_write   (win_req_write),
      .win_req_tcm     (win_req_tcm),
      .win_req_addr    (win_req_addr),
      .win_req_wdata   (win_req_wdata),
      .win_req_strb    (win_req_strb),
      .win_req_inject  (win_req_inject),
      .win_rsp_valid   (win_rsp_valid),
      .win_rsp_rdata   (win_rsp_rdata),
      .win_rsp_err     (win_rsp_err)
  );

  cw_regs u_regs (
      .clk                  (clk),
      .por_n                (por_rst_n),
      .rst_n                (rst_n),
      .apb_reg_valid        (apb_reg_valid),
      .apb_reg_write        (apb_reg_write),
      .apb_reg_addr         (apb_reg_addr),
      .apb_reg_wdata        (apb_reg_wdata),
      .apb_reg_strb         (apb_reg_strb),
      .apb_reg_rdata        (apb_reg_rdata),
      .apb_reg_err          (apb_reg_err),
      .reg0_req_valid       (gate_reg_req_valid),
      .reg0_req_ready       (gate_reg_req_ready),
      .reg0_req_addr        (gate_reg_req_addr),
      .reg0_req_write       (gate_reg_req_write),
      .reg0_req_wdata       (gate_reg_req_wdata),
      .reg0_rsp_valid       (gate_reg_rsp_valid),
      .reg0_rsp_rdata       (gate_reg_rsp_rdata),
      .reg0_rsp_err         (gate_reg_rsp_err),
      .reg1_req_valid       (gate1_reg_req_valid),
      .reg1_req_ready       (gate1_reg_req_ready),
      .reg1_req_addr        (gate1_reg_req_addr),
      .reg1_req_write       (gate1_reg_req_write),
      .reg1_req_wdata       (gate1_reg_req_wdata),
      .reg1_rsp_valid       (gate1_reg_rsp_valid),
      .reg1_rsp_rdata       (gate1_reg_rsp_rdata),
      .reg1_rsp_err         (gate1_reg_rsp_err),
      .stat_init_done       (stat_init_done),
      .stat_rollback        (stat_rollback),
      .stat_replay          (stat_replay),
      .stat_safe_state      (safe_state),
      .stat_selftest_busy   (stat_selftest_busy),
      .stat_ckpt_valid      (stat_ckpt_valid),
      .stat_ckpt_hold       (stat_ckpt_hold),
      .stat_recovery_valid  (stat_recovery_valid),
      .stat_recovery_cycles (stat_recovery_cycles),
      .stat_selftest_valid  (1'b1),
      .stat_selftest_value  (stat_selftest_status),
      .stat_forward         (stat_forward),
      .stat_forward_event   (stat_forward_event && !quiesce),
      .stat_forward_minority(stat_forward_minority),
      .stat_fallback_event  (stat_fallback_event && !quiesce),
      .stat_forward_fallback(stat_forward_fallback),
      .flt_status           (flt_status),
      .flt_first            (flt_first),
      .flt_alarm_count      (flt_alarm_count),
      .flt_rollback_count   (flt_rollback_count),
      .flt_corr_count       (flt_corr_count),
      .flt_ecc_addr         (flt_ecc_addr),
      .flt_bus_addr         (flt_bus_addr),
      .flt_clear            (flt_clear),
      .flt_ack              (flt_ack),
      .flt_safe_req         (flt_safe_req),
      .wdg_kick             (wdg_kick),
      .win_inject_clear     (win_inject_clear),
      .cfg_run              (cfg_run),
      .cfg_scrub_en         (cfg_scrub_en),
      .cfg_split            (cfg_split),
      .cfg_triple           (cfg_triple),
      .cfg_locked           (cfg_locked),
      .cfg_boot_addr        (cfg_boot_addr),
      .cfg_boot_addr1       (cfg_boot_addr1),
      .cfg_debug_addr       (cfg_debug_addr),
      .cfg_ckpt_interval    (cfg_ckpt_interval),
      .cfg_bus_timeout      (cfg_bus_timeout),
      .cfg_scrub_interval   (cfg_scrub_interval),
      .cfg_wdg_en           (cfg_wdg_en),
      .cfg_wdg_min          (cfg_wdg_min),
      .cfg_wdg_max          (cfg_wdg_max),
      .cfg_react_timeout    (cfg_react_timeout),
      .cfg_errpin_period    (cfg_errpin_period),
      .cfg_irq_en           (cfg_irq_en),
      .cfg_selftest_period  (cfg_selftest_period),
      .cfg_ecc_inject       (cfg_ecc_inject)
  );

  // fault sources, where the watchdog, the interrupted rollback, the reaction timer and the
  // software request come from the power-on domain
  assign flt_src_func[CW_FAULT_TCM_CORR] = src_tcm_corr;
  assign flt_src_func[CW_FAULT_LOG_CORR] = src_log_corr;
  assign flt_src_func[CW_FAULT_ALARM] = src_alarm;
  assign flt_src_func[CW_FAULT_RECOVERED] = src_recovered;
  assign flt_src_func[CW_FAULT_ESCALATED] = src_escalated;
  assign flt_src_func[CW_FAULT_CMP_PAIR] = src_cmp_pair;
  assign flt_src_func[CW_FAULT_SELFTEST] = src_selftest;
  assign flt_src_func[CW_FAULT_TCM_UNCORR] = src_tcm_uncorr;
  assign flt_src_func[CW_FAULT_LOG_UNCORR] = src_log_uncorr;
  assign flt_src_func[CW_FAULT_WATCHDOG] = 1'b0;
  assign flt_src_func[CW_FAULT_REACTION] = 1'b0;
  assign flt_src_func[CW_FAULT_BUS_TIMEOUT] = gate_timeout | gate1_timeout;
  assign flt_src_func[CW_FAULT_BUS_ERROR] = mst_fault_err;
  assign flt_src_func[CW_FAULT_RB_INTERRUPTED] = 1'b0;
  assign flt_src_func[CW_FAULT_ALARM_FATAL] = src_alarm & (CW_HAS_ROLLBACK == 0);
  assign flt_src_func[CW_FAULT_SAFE_REQ] = 1'b0;
  assign flt_src_func[CW_FAULT_RB_WINDOW] = src_rb_window;
  assign flt_src_func[CW_FAULT_RB_LIMIT] = src_rb_limit;
  assign flt_src_func[CW_FAULT_RB_MISMATCH] = src_rb_mismatch;
  assign flt_src_func[CW_FAULT_ALARM_THIRD] = flt_alarm_third;
  assign flt_src_func[CW_FAULT_FORWARD] = flt_forward;

  // functional sources are ignored from the quiesce cycle until the reset ends, so
  // the asynchronous clear never reaches a power-on flop
  assign flt_src = (flt_src_func & {CW_FAULT_SRC_W{~quiesce}}) |
      ({{(CW_FAULT_SRC_W - 1) {1'b0}}, wdg_fault} << CW_FAULT_WATCHDOG) |
      ({{(CW_FAULT_SRC_W - 1) {1'b0}}, src_rb_interrupted} << CW_FAULT_RB_INTERRUPTED);

  // a time-out of core 0 is recorded before one of core 1 in the same cycle
  assign flt_src_bus_addr = gate_timeout ? gate_timeout_addr :
      (gate1_timeout ? gate1_timeout_addr : mst_fault_addr);

  cw_fault u_fault (
      .clk               (clk),
      .por_n             (por_rst_n),
      .src_fault         (flt_src),
      .src_ecc_addr      (src_tcm_addr),
      .src_bus_addr      (flt_src_bus_addr),
      .cfg_run           (cfg_run),
      .cfg_irq_en        (cfg_irq_en),
      .cfg_react_timeout (cfg_react_timeout),
      .cfg_errpin_period (cfg_errpin_period),
      .flt_clear         (flt_clear),
      .flt_ack           (flt_ack),
      .flt_safe_req      (flt_safe_req),
      .flt_status        (flt_status),
      .flt_first         (flt_first),
      .flt_alarm_count   (flt_alarm_count),
      .flt_rollback_count(flt_rollback_count),
      .flt_corr_count    (flt_corr_count),
      .flt_ecc_addr      (flt_ecc_addr),
      .flt_bus_addr      (flt_bus_addr),
      .flt_halt          (flt_halt),
      .flt_quiesce       (flt_quiesce),
      .fault_irq         (fault_irq),
      .err_pin           (err_pin),
      .safe_state        (flt_safe_state)
  );

  cw_wdg u_wdg (
      .clk        (clk),
      .por_n      (por_rst_n),
      .cfg_run    (cfg_run),
      .cfg_wdg_en (cfg_wdg_en),
      .cfg_wdg_min(cfg_wdg_min),
      .cfg_wdg_max(cfg_wdg_max),
      .wdg_kick   (wdg_kick),
      .wdg_fault  (wdg_fault),
      .wdg_safe   (wdg_safe)
  );

  // the record fields are matched inside the gate, and the aggregator's halt and quiesce are
  // replaced by the safe-state output
  wire unused_outputs = &{
    1'b0,
    gate_rec_done,
    gate_rec_addr,
    gate_rec_size,
    gate_rec_write,
    gate_rec_wdata,
    gate_rec_priv,
    gate_rec_rdata,
    gate_rec_err,
    cfg_locked,
    flt_halt,
    flt_quiesce
  };

  // the watchdog reaches the safe state on its own path, and the halt, the gate drop and the
  // master quiesce all follow this output, so none of them lags the pin by a cycle
  assign safe_state = flt_safe_state | wdg_safe;

endmodule
