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

  // shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"
  `include "cw_tcm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // axi4 master, write address
  output wire [CW_AXI_ID_W-1:0] axi_awid;
  output wire [CW_ADDR_W-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_awlock;
  output wire [3:0] axi_awcache;
  output wire [2:0] axi_awprot;
  output wire [3:0] axi_awqos;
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
  input wire [1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;

  // axi4 master, read address
  output wire [CW_AXI_ID_W-1:0] axi_arid;
  output wire [CW_ADDR_W-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arlock;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;
  output wire [3:0] axi_arqos;
  output wire axi_arvalid;
  input wire axi_arready;

  // axi4 master, read data
  input wire [CW_AXI_ID_W-1:0] axi_rid;
  input wire [CW_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;

  // apb slave
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CW_APB_ADDR_W-1:0] apb_paddr;
  input wire [CW_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire apb_pready;
  output wire [CW_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // per-hart interrupts and debug request, hart 1 used in split mode
  input wire [1:0] irq_ext;
  input wire [1:0] irq_timer;
  input wire [1:0] irq_soft;
  input wire [1:0] debug_req;
  input wire [CW_XLEN-1:0] mtime;

  // safety outputs
  output wire fault_irq;
  output wire err_pin;
  output wire safe_state;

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

  // every input of the core, in the order of the checker copy
  localparam CORE_IN_W = 2 * CW_ADDR_W + CW_XLEN + 2 + (3 + CW_XLEN) + (3 + CW_XLEN) +
      (2 + CW_XLEN) + (4 + CW_XLEN) + (3 + CW_STEP_W + CW_REPLAY_KIND_W + CW_CAUSE_W + CW_XLEN) +
      1 + (1 + CW_ARCH_IDX_W + CW_XLEN);

  localparam REG_DATA_W = 32;
  localparam STRB_W = 4;
  localparam INJECT_W = 2;
  localparam IRQ_EN_W = 2;
  localparam GATE_TAG_W = 8;
  localparam WORD_LSB = 3;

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
  wire check_rst_n;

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
  wire main_ctl_halt;
  wire main_ctl_flush;
  wire main_imem_req_ready;
  wire main_imem_rsp_valid;
  wire [CW_XLEN-1:0] main_imem_rsp_data;
  wire main_imem_rsp_err;
  wire main_dmem_req_ready;
  wire main_dmem_rsp_valid;
  wire [CW_XLEN-1:0] main_dmem_rsp_rdata;
  wire main_dmem_rsp_err;
  wire main_dev_rsp_valid;
  wire [CW_XLEN-1:0] main_dev_rsp_rdata;
  wire main_dev_rsp_err;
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
  wire [CW_XLEN-1:0] main_restore_data;

  // main core outputs
  wire main_imem_req_valid;
  wire [CW_ADDR_W-1:0] main_imem_req_addr;
  wire main_dmem_req_valid;
  wire [CW_ADDR_W-1:0] main_dmem_req_addr;
  wire [CW_SIZE_W-1:0] main_dmem_req_size;
  wire main_dmem_req_write;
  wire [CW_AMO_OP_W-1:0] main_dmem_req_amo;
  wire [CW_XLEN-1:0] main_dmem_req_wdata;
  wire main_dev_req_valid;
  wire [CW_ADDR_W-1:0] main_dev_req_addr;
  wire [CW_SIZE_W-1:0] main_dev_req_size;
  wire main_dev_req_write;
  wire [CW_XLEN-1:0] main_dev_req_wdata;
  wire main_dev_req_priv;
  wire main_ckpt_hold;
  wire main_ckpt_tap_valid;
  wire [CW_TAP_W-1:0] main_ckpt_tap_data;
  wire main_ret_valid;
  wire [CW_XLEN-1:0] main_ret_pc;
  wire [CW_INSN_W-1:0] main_ret_insn;
  wire [CW_STEP_W-1:0] main_ret_step;
  wire [CW_REG_IDX_W-1:0] main_ret_rd;
  wire main_ret_rd_we;
  wire [CW_XLEN-1:0] main_ret_rd_data;
  wire main_ret_input_read;
  wire [CW_TRAP_KIND_W-1:0] main_ret_trap_kind;
  wire [CW_CAUSE_W-1:0] main_ret_trap_cause;
  wire [CW_XLEN-1:0] main_ret_trap_tval;
  wire [CW_XLEN-1:0] main_sig_value;
  wire [1:0] main_stat_priv;
  wire main_stat_debug_mode;
  wire main_stat_wfi;
  wire main_stat_idle;
  wire [CW_XLEN-1:0] main_tap_fold;

  // checker core inputs, the main inputs two cycles late
  wire [CORE_IN_W-1:0] main_in_bus;
  wire [CORE_IN_W-1:0] check_in_bus;
  wire [CW_ADDR_W-1:0] check_cfg_boot_addr;
  wire [CW_ADDR_W-1:0] check_cfg_debug_addr;
  wire [CW_XLEN-1:0] check_cfg_hart_id;
  wire check_ctl_halt;
  wire check_ctl_flush;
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
  wire [CW_XLEN-1:0] check_restore_data;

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
  wire [CW_XLEN-1:0] check_sig_value;
  wire [1:0] check_stat_priv;
  wire check_stat_debug_mode;
  wire check_stat_wfi;
  wire check_stat_idle;
  wire [CW_XLEN-1:0] check_tap_fold;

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

  // comparator
  wire cmp_mask;
  wire cmp_armed;
  wire cmp_rail_a;
  wire cmp_rail_b_n;
  wire cmp_alarm;
  wire cmp_alarm_unit;
  wire cmp_window_a;
  wire cmp_window_b;
  wire cmp_pass_commit;
  wire cmp_pass_drop;
  wire gate_cmp_armed;
  wire gate_cmp_alarm;
  wire cmp_pair_fault;
  wire cmp_selftest_fault;
  wire cmp_selftest_busy;
  wire [REG_DATA_W-1:0] cmp_selftest_status;
  reg cmp_alarm_q;
  wire cmp_alarm_event;

  // tcm
  wire dmem_to_dtcm;
  wire itcm_init_done;
  wire itcm_fetch_req_ready;
  wire itcm_fetch_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] itcm_fetch_rsp_data;
  wire itcm_fetch_rsp_err;
  wire itcm_data_req_valid;
  wire itcm_data_req_ready;
  wire itcm_data_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] itcm_data_rsp_rdata;
  wire itcm_data_rsp_err;
  wire itcm_undo_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] itcm_undo_addr;
  wire [CW_TCM_DATA_W-1:0] itcm_undo_data;
  wire itcm_unwind_ready;
  wire itcm_win_req_valid;
  wire itcm_win_req_ready;
  wire itcm_win_rsp_valid;
  wire [CW_TCM_WIN_DATA_W-1:0] itcm_win_rsp_rdata;
  wire itcm_win_rsp_err;
  wire [CW_TCM_SRCS-1:0] itcm_err_corr;
  wire [CW_TCM_SRCS-1:0] itcm_err_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] itcm_err_addr;
  wire dtcm_init_done;
  wire dtcm_fetch_req_ready;
  wire dtcm_fetch_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] dtcm_fetch_rsp_data;
  wire dtcm_fetch_rsp_err;
  wire dtcm_data_req_valid;
  wire dtcm_data_req_ready;
  wire dtcm_data_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] dtcm_data_rsp_rdata;
  wire dtcm_data_rsp_err;
  wire dtcm_undo_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] dtcm_undo_addr;
  wire [CW_TCM_DATA_W-1:0] dtcm_undo_data;
  wire dtcm_unwind_ready;
  wire dtcm_win_req_valid;
  wire dtcm_win_req_ready;
  wire dtcm_win_rsp_valid;
  wire [CW_TCM_WIN_DATA_W-1:0] dtcm_win_rsp_rdata;
  wire dtcm_win_rsp_err;
  wire [CW_TCM_SRCS-1:0] dtcm_err_corr;
  wire [CW_TCM_SRCS-1:0] dtcm_err_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] dtcm_err_addr;

  // commit gate
  wire gate_ckpt_req;
  wire gate_ckpt_done;
  wire gate_replay_mismatch;
  wire gate_rec_valid;
  wire gate_rec_done;
  wire [CW_ADDR_W-1:0] gate_rec_addr;
  wire [CW_SIZE_W-1:0] gate_rec_size;
  wire gate_rec_write;
  wire [CW_XLEN-1:0] gate_rec_wdata;
  wire gate_rec_priv;
  wire [CW_XLEN-1:0] gate_rec_rdata;
  wire gate_rec_err;
  wire [GATE_TAG_W-1:0] gate_rec_tag;
  wire gate_rec_single;
  wire gate_rec_double;
  wire gate_reg_req_valid;
  wire gate_reg_req_ready;
  wire [CW_REG_OFFSET_W-1:0] gate_reg_req_addr;
  wire gate_reg_req_write;
  wire [REG_DATA_W-1:0] gate_reg_req_wdata;
  wire gate_reg_rsp_valid;
  wire [REG_DATA_W-1:0] gate_reg_rsp_rdata;
  wire gate_reg_rsp_err;
  wire gate_mst_req_valid;
  wire gate_mst_req_ready;
  wire [CW_ADDR_W-1:0] gate_mst_req_addr;
  wire [CW_SIZE_W-1:0] gate_mst_req_size;
  wire gate_mst_req_write;
  wire [CW_XLEN-1:0] gate_mst_req_wdata;
  wire gate_mst_req_priv;
  wire gate_mst_rsp_valid;
  wire [CW_XLEN-1:0] gate_mst_rsp_rdata;
  wire gate_mst_rsp_err;
  wire gate_timeout;
  wire [CW_ADDR_W-1:0] gate_timeout_addr;

  // axi master
  wire mst1_req_ready;
  wire mst1_rsp_valid;
  wire [CW_XLEN-1:0] mst1_rsp_rdata;
  wire mst1_rsp_err;
  wire mst_fault_err;
  wire [CW_ADDR_W-1:0] mst_fault_addr;

  // apb slave and window
  wire apb_reg_valid;
  wire apb_reg_write;
  wire [CW_REG_OFFSET_W-1:0] apb_reg_addr;
  wire [CW_APB_DATA_W-1:0] apb_reg_wdata;
  wire [STRB_W-1:0] apb_reg_strb;
  wire [CW_APB_DATA_W-1:0] apb_reg_rdata;
  wire apb_reg_err;
  wire win_inject_clear;
  wire win_req_valid;
  wire win_req_ready;
  wire win_req_write;
  wire win_req_tcm;
  wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  wire [CW_APB_DATA_W-1:0] win_req_wdata;
  wire [STRB_W-1:0] win_req_strb;
  wire [INJECT_W-1:0] win_req_inject;
  wire win_rsp_valid;
  wire [CW_APB_DATA_W-1:0] win_rsp_rdata;
  wire win_rsp_err;

  // register block
  wire reg1_req_ready;
  wire reg1_rsp_valid;
  wire [REG_DATA_W-1:0] reg1_rsp_rdata;
  wire reg1_rsp_err;
  wire stat_init_done;
  wire cfg_run;
  wire cfg_scrub_en;
  wire cfg_split;
  wire cfg_locked;
  wire [CW_ADDR_W-1:0] cfg_boot_addr;
  wire [CW_ADDR_W-1:0] cfg_boot_addr1;
  wire [CW_ADDR_W-1:0] cfg_debug_addr;
  wire [REG_DATA_W-1:0] cfg_ckpt_interval;
  wire [REG_DATA_W-1:0] cfg_bus_timeout;
  wire [REG_DATA_W-1:0] cfg_scrub_interval;
  wire cfg_wdg_en;
  wire [REG_DATA_W-1:0] cfg_wdg_min;
  wire [REG_DATA_W-1:0] cfg_wdg_max;
  wire [REG_DATA_W-1:0] cfg_react_timeout;
  wire [REG_DATA_W-1:0] cfg_errpin_period;
  wire [IRQ_EN_W-1:0] cfg_irq_en;
  wire [REG_DATA_W-1:0] cfg_selftest_period;
  wire [INJECT_W-1:0] cfg_ecc_inject;

  // fault collection and watchdog
  wire [CW_FAULT_SRC_W-1:0] flt_src;
  wire [CW_FAULT_SRC_W-1:0] flt_src_func;
  wire [CW_ADDR_W-1:0] flt_src_ecc_addr;
  wire [CW_ADDR_W-1:0] flt_src_bus_addr;
  wire [CW_FAULT_SRC_W-1:0] flt_status;
  wire [CW_FAULT_SRC_W-1:0] flt_first;
  wire [REG_DATA_W-1:0] flt_alarm_count;
  wire [REG_DATA_W-1:0] flt_rollback_count;
  wire [REG_DATA_W-1:0] flt_corr_count;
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

  // resets
  cw_rst_sync u_rst (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .por_rst_n   (por_rst_n),
      .func_quiesce(func_quiesce),
      .func_rst_n  (func_rst_n)
  );

  // the checker leaves reset two cycles after the main core, as every other input
  cw_skew #(
      .WIDTH(1)
  ) u_check_rst (
      .clk     (clk),
      .rst_n   (func_rst_n),
      .skew_in (1'b1),
      .skew_out(check_rst_n)
  );

  // interrupts, debug request and time sampled once, so both cores see one value
  always @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      in_irq_ext_q <= 1'b0;
      in_irq_timer_q <= 1'b0;
      in_irq_soft_q <= 1'b0;
      in_debug_req_q <= 1'b0;
      in_mtime_q <= {CW_XLEN{1'b0}};
    end else begin
      in_irq_ext_q <= irq_ext[0];
      in_irq_timer_q <= irq_timer[0];
      in_irq_soft_q <= irq_soft[0];
      in_debug_req_q <= debug_req[0];
      in_mtime_q <= mtime;
    end
  end

  // main core inputs
  assign main_cfg_boot_addr = cfg_boot_addr;
  assign main_cfg_debug_addr = cfg_debug_addr;
  assign main_cfg_hart_id = {CW_XLEN{1'b0}};
  assign main_ctl_halt = ~cfg_run | safe_state;
  assign main_ctl_flush = 1'b0;

  // recovery ports idle without a rollback controller
  assign main_replay_active = 1'b0;
  assign main_replay_event_valid = 1'b0;
  assign main_replay_event_step = {CW_STEP_W{1'b0}};
  assign main_replay_event_kind = CW_REPLAY_IRQ;
  assign main_replay_event_cause = {CW_CAUSE_W{1'b0}};
  assign main_replay_read_valid = 1'b0;
  assign main_replay_read_value = {CW_XLEN{1'b0}};
  assign main_ckpt_req = 1'b0;
  assign main_restore_valid = 1'b0;
  assign main_restore_index = CW_ARCH_PC;
  assign main_restore_data = {CW_XLEN{1'b0}};

  cw_core u_main (
      .clk               (clk),
      .rst_n             (func_rst_n),
      .cfg_boot_addr     (main_cfg_boot_addr),
      .cfg_debug_addr    (main_cfg_debug_addr),
      .cfg_hart_id       (main_cfg_hart_id),
      .ctl_halt          (main_ctl_halt),
      .ctl_flush         (main_ctl_flush),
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
      .irq_ext           (in_irq_ext_q),
      .irq_timer         (in_irq_timer_q),
      .irq_soft          (in_irq_soft_q),
      .debug_req         (in_debug_req_q),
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
      .sig_value         (main_sig_value),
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
    main_ctl_halt,
    main_ctl_flush,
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
    in_irq_ext_q,
    in_irq_timer_q,
    in_irq_soft_q,
    in_debug_req_q,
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
    main_restore_data
  };

  cw_skew #(
      .WIDTH(CORE_IN_W)
  ) u_check_skew (
      .clk     (clk),
      .rst_n   (func_rst_n),
      .skew_in (main_in_bus),
      .skew_out(check_in_bus)
  );

  assign {
    check_cfg_boot_addr,
    check_cfg_debug_addr,
    check_cfg_hart_id,
    check_ctl_halt,
    check_ctl_flush,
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
    check_restore_data
  } = check_in_bus;

  // the checker's requests are never served; its outputs reach the comparator only
  cw_core u_check (
      .clk               (clk),
      .rst_n             (check_rst_n),
      .cfg_boot_addr     (check_cfg_boot_addr),
      .cfg_debug_addr    (check_cfg_debug_addr),
      .cfg_hart_id       (check_cfg_hart_id),
      .ctl_halt          (check_ctl_halt),
      .ctl_flush         (check_ctl_flush),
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
      .sig_value         (check_sig_value),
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
    main_sig_value,
    main_ckpt_hold,
    main_ckpt_tap_valid,
    main_tap_fold,
    main_stat_priv,
    main_stat_debug_mode,
    main_stat_wfi,
    main_stat_idle
  };

  cw_skew #(
      .WIDTH(MAIN_OUT_W)
  ) u_main_skew (
      .clk     (clk),
      .rst_n   (func_rst_n),
      .skew_in (main_out_bus),
      .skew_out(main_out_d2)
  );

  assign {
    cmp_main_fetch,
    cmp_main_data,
    cmp_main_dev,
    cmp_main_retire,
    cmp_main_sig,
    cmp_main_ckpt,
    cmp_main_status
  } = main_out_d2;

  assign cmp_check_fetch = {check_imem_req_valid, check_imem_req_addr};
  assign cmp_check_data = {
    check_dmem_req_valid,
    check_dmem_req_addr,
    check_dmem_req_size,
    check_dmem_req_write,
    check_dmem_req_amo,
    check_dmem_req_wdata
  };
  assign cmp_check_dev = {
    check_dev_req_valid,
    check_dev_req_addr,
    check_dev_req_size,
    check_dev_req_write,
    check_dev_req_wdata,
    check_dev_req_priv
  };
  assign cmp_check_retire = {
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
  assign cmp_check_sig = check_sig_value;
  assign cmp_check_ckpt = {check_ckpt_hold, check_ckpt_tap_valid, check_tap_fold};
  assign cmp_check_status = {
    check_stat_priv, check_stat_debug_mode, check_stat_wfi, check_stat_idle
  };

  // comparator, armed after the skew has filled
  assign cmp_mask = 1'b0;

  cw_cmp #(
      .FETCH_W (FETCH_W),
      .DATA_W  (DATA_W),
      .DEV_W   (DEV_W),
      .RETIRE_W(RETIRE_W),
      .SIG_W   (SIG_W),
      .CKPT_W  (CKPT_W),
      .STATUS_W(STATUS_W)
  ) u_cmp (
      .clk                (clk),
      .rst_n              (func_rst_n),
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
      .cmp_selftest_period(cfg_selftest_period),
      .cmp_armed          (cmp_armed),
      .cmp_rail_a         (cmp_rail_a),
      .cmp_rail_b_n       (cmp_rail_b_n),
      .cmp_alarm          (cmp_alarm_unit),
      .cmp_window_a       (cmp_window_a),
      .cmp_window_b       (cmp_window_b),
      .cmp_pair_fault     (cmp_pair_fault),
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

  // an alarm that persists over several cycles is one event
  always @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      cmp_alarm_q <= 1'b0;
    end else begin
      cmp_alarm_q <= cmp_alarm;
    end
  end

  assign cmp_alarm_event = cmp_alarm & ~cmp_alarm_q;

  // data accesses go to the tcm named by address bit 16
  assign dmem_to_dtcm = (main_dmem_req_addr[CW_ADDR_W-1:CW_TCM_OFFSET_W] ==
      CW_DTCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W]);
  assign itcm_data_req_valid = main_dmem_req_valid & ~dmem_to_dtcm;
  assign dtcm_data_req_valid = main_dmem_req_valid & dmem_to_dtcm;
  assign main_dmem_req_ready = dmem_to_dtcm ? dtcm_data_req_ready : itcm_data_req_ready;

  // both tcms answer exactly two cycles after acceptance, so responses never meet
  assign main_dmem_rsp_valid = itcm_data_rsp_valid | dtcm_data_rsp_valid;
  assign main_dmem_rsp_rdata = dtcm_data_rsp_valid ? dtcm_data_rsp_rdata : itcm_data_rsp_rdata;
  assign main_dmem_rsp_err = dtcm_data_rsp_valid ? dtcm_data_rsp_err : itcm_data_rsp_err;

  assign main_imem_req_ready = itcm_fetch_req_ready;
  assign main_imem_rsp_valid = itcm_fetch_rsp_valid;
  assign main_imem_rsp_data = itcm_fetch_rsp_data;
  assign main_imem_rsp_err = itcm_fetch_rsp_err;

  // window to the tcm named by the apb address
  assign itcm_win_req_valid = win_req_valid & ~win_req_tcm;
  assign dtcm_win_req_valid = win_req_valid & win_req_tcm;
  assign win_req_ready = win_req_tcm ? dtcm_win_req_ready : itcm_win_req_ready;
  assign win_rsp_valid = itcm_win_rsp_valid | dtcm_win_rsp_valid;
  assign win_rsp_rdata = dtcm_win_rsp_valid ? dtcm_win_rsp_rdata : itcm_win_rsp_rdata;
  assign win_rsp_err = dtcm_win_rsp_valid ? dtcm_win_rsp_err : itcm_win_rsp_err;

  assign stat_init_done = itcm_init_done & dtcm_init_done;

  cw_tcm #(
      .TCM_ID(0)
  ) u_itcm (
      .clk            (clk),
      .rst_n          (func_rst_n),
      .por_rst_n      (por_rst_n),
      .quiesce        (func_quiesce),
      .init_done      (itcm_init_done),
      .fetch_req_valid(main_imem_req_valid),
      .fetch_req_addr (main_imem_req_addr[CW_TCM_OFFSET_W-1:WORD_LSB]),
      .fetch_req_ready(itcm_fetch_req_ready),
      .fetch_rsp_valid(itcm_fetch_rsp_valid),
      .fetch_rsp_data (itcm_fetch_rsp_data),
      .fetch_rsp_err  (itcm_fetch_rsp_err),
      .data_req_valid (itcm_data_req_valid),
      .data_req_addr  (main_dmem_req_addr[CW_TCM_OFFSET_W-1:0]),
      .data_req_size  (main_dmem_req_size),
      .data_req_write (main_dmem_req_write),
      .data_req_amo   (main_dmem_req_amo),
      .data_req_wdata (main_dmem_req_wdata),
      .data_req_ready (itcm_data_req_ready),
      .data_rsp_valid (itcm_data_rsp_valid),
      .data_rsp_rdata (itcm_data_rsp_rdata),
      .data_rsp_err   (itcm_data_rsp_err),
      .undo_valid     (itcm_undo_valid),
      .undo_addr      (itcm_undo_addr),
      .undo_data      (itcm_undo_data),
      .undo_ready     (1'b1),
      .unwind_valid   (1'b0),
      .unwind_addr    ({CW_TCM_WORD_ADDR_W{1'b0}}),
      .unwind_data    ({CW_TCM_DATA_W{1'b0}}),
      .unwind_ready   (itcm_unwind_ready),
      .win_req_valid  (itcm_win_req_valid),
      .win_req_write  (win_req_write),
      .win_req_addr   (win_req_addr),
      .win_req_wdata  (win_req_wdata),
      .win_req_strb   (win_req_strb),
      .win_req_inject (win_req_inject),
      .win_req_ready  (itcm_win_req_ready),
      .win_rsp_valid  (itcm_win_rsp_valid),
      .win_rsp_rdata  (itcm_win_rsp_rdata),
      .win_rsp_err    (itcm_win_rsp_err),
      .scrub_en       (cfg_scrub_en),
      .scrub_interval (cfg_scrub_interval),
      .err_corr       (itcm_err_corr),
      .err_uncorr     (itcm_err_uncorr),
      .err_addr       (itcm_err_addr)
  );

  // the dtcm is never fetched from
  cw_tcm #(
      .TCM_ID(1)
  ) u_dtcm (
      .clk            (clk),
      .rst_n          (func_rst_n),
      .por_rst_n      (por_rst_n),
      .quiesce        (func_quiesce),
      .init_done      (dtcm_init_done),
      .fetch_req_valid(1'b0),
      .fetch_req_addr ({CW_TCM_WORD_ADDR_W{1'b0}}),
      .fetch_req_ready(dtcm_fetch_req_ready),
      .fetch_rsp_valid(dtcm_fetch_rsp_valid),
      .fetch_rsp_data (dtcm_fetch_rsp_data),
      .fetch_rsp_err  (dtcm_fetch_rsp_err),
      .data_req_valid (dtcm_data_req_valid),
      .data_req_addr  (main_dmem_req_addr[CW_TCM_OFFSET_W-1:0]),
      .data_req_size  (main_dmem_req_size),
      .data_req_write (main_dmem_req_write),
      .data_req_amo   (main_dmem_req_amo),
      .data_req_wdata (main_dmem_req_wdata),
      .data_req_ready (dtcm_data_req_ready),
      .data_rsp_valid (dtcm_data_rsp_valid),
      .data_rsp_rdata (dtcm_data_rsp_rdata),
      .data_rsp_err   (dtcm_data_rsp_err),
      .undo_valid     (dtcm_undo_valid),
      .undo_addr      (dtcm_undo_addr),
      .undo_data      (dtcm_undo_data),
      .undo_ready     (1'b1),
      .unwind_valid   (1'b0),
      .unwind_addr    ({CW_TCM_WORD_ADDR_W{1'b0}}),
      .unwind_data    ({CW_TCM_DATA_W{1'b0}}),
      .unwind_ready   (dtcm_unwind_ready),
      .win_req_valid  (dtcm_win_req_valid),
      .win_req_write  (win_req_write),
      .win_req_addr   (win_req_addr),
      .win_req_wdata  (win_req_wdata),
      .win_req_strb   (win_req_strb),
      .win_req_inject (win_req_inject),
      .win_req_ready  (dtcm_win_req_ready),
      .win_rsp_valid  (dtcm_win_rsp_valid),
      .win_rsp_rdata  (dtcm_win_rsp_rdata),
      .win_rsp_err    (dtcm_win_rsp_err),
      .scrub_en       (cfg_scrub_en),
      .scrub_interval (cfg_scrub_interval),
      .err_corr       (dtcm_err_corr),
      .err_uncorr     (dtcm_err_uncorr),
      .err_addr       (dtcm_err_addr)
  );

  // checkpoint hook answered as the compare of the request passes
  cw_skew #(
      .WIDTH(1),
      .DEPTH(GATE_CKPT_DELAY)
  ) u_gate_ckpt (
      .clk     (clk),
      .rst_n   (func_rst_n),
      .skew_in (gate_ckpt_req),
      .skew_out(gate_ckpt_done)
  );

  cw_gate #(
      .TAG_W(GATE_TAG_W)
  ) u_gate (
      .clk                 (clk),
      .rst_n               (func_rst_n),
      .cfg_bus_timeout     (cfg_bus_timeout),
      .cfg_split           (1'b0),
      .cmp_armed           (gate_cmp_armed),
      .cmp_alarm           (gate_cmp_alarm),
      .gate_drop           (safe_state),
      .dev_req_valid       (main_dev_req_valid),
      .dev_req_addr        (main_dev_req_addr),
      .dev_req_size        (main_dev_req_size),
      .dev_req_write       (main_dev_req_write),
      .dev_req_wdata       (main_dev_req_wdata),
      .dev_req_priv        (main_dev_req_priv),
      .dev_rsp_valid       (main_dev_rsp_valid),
      .dev_rsp_rdata       (main_dev_rsp_rdata),
      .dev_rsp_err         (main_dev_rsp_err),
      .gate_ckpt_req       (gate_ckpt_req),
      .gate_ckpt_done      (gate_ckpt_done),
      .gate_ckpt_tag       ({GATE_TAG_W{1'b0}}),
      .gate_replay_arm     (1'b0),
      .gate_replay_tag     ({GATE_TAG_W{1'b0}}),
      .gate_replay_mismatch(gate_replay_mismatch),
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
      .mst_rsp_valid       (gate_mst_rsp_valid),
      .mst_rsp_rdata       (gate_mst_rsp_rdata),
      .mst_rsp_err         (gate_mst_rsp_err),
      .gate_timeout        (gate_timeout),
      .gate_timeout_addr   (gate_timeout_addr)
  );

  // port 1 serves a second gate, which lockstep does not have
  cw_axi_master u_axi (
      .clk           (clk),
      .rst_n         (func_rst_n),
      .mst_quiesce   (safe_state),
      .mst0_req_valid(gate_mst_req_valid),
      .mst0_req_ready(gate_mst_req_ready),
      .mst0_req_addr (gate_mst_req_addr),
      .mst0_req_size (gate_mst_req_size),
      .mst0_req_write(gate_mst_req_write),
      .mst0_req_wdata(gate_mst_req_wdata),
      .mst0_req_priv (gate_mst_req_priv),
      .mst0_rsp_valid(gate_mst_rsp_valid),
      .mst0_rsp_rdata(gate_mst_rsp_rdata),
      .mst0_rsp_err  (gate_mst_rsp_err),
      .mst1_req_valid(1'b0),
      .mst1_req_ready(mst1_req_ready),
      .mst1_req_addr ({CW_ADDR_W{1'b0}}),
      .mst1_req_size (CW_SIZE_B),
      .mst1_req_write(1'b0),
      .mst1_req_wdata({CW_XLEN{1'b0}}),
      .mst1_req_priv (1'b0),
      .mst1_rsp_valid(mst1_rsp_valid),
      .mst1_rsp_rdata(mst1_rsp_rdata),
      .mst1_rsp_err  (mst1_rsp_err),
      .mst_fault_err (mst_fault_err),
      .mst_fault_addr(mst_fault_addr),
      .axi_awid      (axi_awid),
      .axi_awaddr    (axi_awaddr),
      .axi_awlen     (axi_awlen),
      .axi_awsize    (axi_awsize),
      .axi_awburst   (axi_awburst),
      .axi_awlock    (axi_awlock),
      .axi_awcache   (axi_awcache),
      .axi_awprot    (axi_awprot),
      .axi_awqos     (axi_awqos),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_wdata     (axi_wdata),
      .axi_wstrb     (axi_wstrb),
      .axi_wlast     (axi_wlast),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_bid       (axi_bid),
      .axi_bresp     (axi_bresp),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_arid      (axi_arid),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_arsize    (axi_arsize),
      .axi_arburst   (axi_arburst),
      .axi_arlock    (axi_arlock),
      .axi_arcache   (axi_arcache),
      .axi_arprot    (axi_arprot),
      .axi_arqos     (axi_arqos),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_rid       (axi_rid),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready)
  );

  cw_apb_slave u_apb (
      .clk             (clk),
      .por_n           (por_rst_n),
      .rst_n           (func_rst_n),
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

  // port 1 serves a second gate, which lockstep does not have
  cw_regs u_regs (
      .clk                 (clk),
      .por_n               (por_rst_n),
      .rst_n               (func_rst_n),
      .apb_reg_valid       (apb_reg_valid),
      .apb_reg_write       (apb_reg_write),
      .apb_reg_addr        (apb_reg_addr),
      .apb_reg_wdata       (apb_reg_wdata),
      .apb_reg_strb        (apb_reg_strb),
      .apb_reg_rdata       (apb_reg_rdata),
      .apb_reg_err         (apb_reg_err),
      .reg0_req_valid      (gate_reg_req_valid),
      .reg0_req_ready      (gate_reg_req_ready),
      .reg0_req_addr       (gate_reg_req_addr),
      .reg0_req_write      (gate_reg_req_write),
      .reg0_req_wdata      (gate_reg_req_wdata),
      .reg0_rsp_valid      (gate_reg_rsp_valid),
      .reg0_rsp_rdata      (gate_reg_rsp_rdata),
      .reg0_rsp_err        (gate_reg_rsp_err),
      .reg1_req_valid      (1'b0),
      .reg1_req_ready      (reg1_req_ready),
      .reg1_req_addr       ({CW_REG_OFFSET_W{1'b0}}),
      .reg1_req_write      (1'b0),
      .reg1_req_wdata      ({REG_DATA_W{1'b0}}),
      .reg1_rsp_valid      (reg1_rsp_valid),
      .reg1_rsp_rdata      (reg1_rsp_rdata),
      .reg1_rsp_err        (reg1_rsp_err),
      .stat_init_done      (stat_init_done),
      .stat_rollback       (1'b0),
      .stat_replay         (1'b0),
      .stat_safe_state     (safe_state),
      .stat_selftest_busy  (cmp_selftest_busy),
      .stat_ckpt_valid     (1'b0),
      .stat_ckpt_hold      (main_ckpt_hold),
      .stat_recovery_valid (1'b0),
      .stat_recovery_cycles({REG_DATA_W{1'b0}}),
      .stat_selftest_valid (1'b1),
      .stat_selftest_value (cmp_selftest_status),
      .flt_status          (flt_status),
      .flt_first           (flt_first),
      .flt_alarm_count     (flt_alarm_count),
      .flt_rollback_count  (flt_rollback_count),
      .flt_corr_count      (flt_corr_count),
      .flt_ecc_addr        (flt_ecc_addr),
      .flt_bus_addr        (flt_bus_addr),
      .flt_clear           (flt_clear),
      .flt_ack             (flt_ack),
      .flt_safe_req        (flt_safe_req),
      .wdg_kick            (wdg_kick),
      .win_inject_clear    (win_inject_clear),
      .cfg_run             (cfg_run),
      .cfg_scrub_en        (cfg_scrub_en),
      .cfg_split           (cfg_split),
      .cfg_locked          (cfg_locked),
      .cfg_boot_addr       (cfg_boot_addr),
      .cfg_boot_addr1      (cfg_boot_addr1),
      .cfg_debug_addr      (cfg_debug_addr),
      .cfg_ckpt_interval   (cfg_ckpt_interval),
      .cfg_bus_timeout     (cfg_bus_timeout),
      .cfg_scrub_interval  (cfg_scrub_interval),
      .cfg_wdg_en          (cfg_wdg_en),
      .cfg_wdg_min         (cfg_wdg_min),
      .cfg_wdg_max         (cfg_wdg_max),
      .cfg_react_timeout   (cfg_react_timeout),
      .cfg_errpin_period   (cfg_errpin_period),
      .cfg_irq_en          (cfg_irq_en),
      .cfg_selftest_period (cfg_selftest_period),
      .cfg_ecc_inject      (cfg_ecc_inject)
  );

  // fault sources; without a rollback controller an alarm is fatal in every build
  assign flt_src_func[CW_FAULT_TCM_CORR] = |{itcm_err_corr, dtcm_err_corr};
  assign flt_src_func[CW_FAULT_LOG_CORR] = 1'b0;
  assign flt_src_func[CW_FAULT_ALARM] = cmp_alarm_event;
  assign flt_src_func[CW_FAULT_RECOVERED] = 1'b0;
  assign flt_src_func[CW_FAULT_ESCALATED] = 1'b0;
  assign flt_src_func[CW_FAULT_CMP_PAIR] = cmp_pair_fault;
  assign flt_src_func[CW_FAULT_SELFTEST] = cmp_selftest_fault;
  assign flt_src_func[CW_FAULT_TCM_UNCORR] = |{itcm_err_uncorr, dtcm_err_uncorr};
  assign flt_src_func[CW_FAULT_LOG_UNCORR] = 1'b0;
  assign flt_src_func[CW_FAULT_WATCHDOG] = 1'b0;
  assign flt_src_func[CW_FAULT_REACTION] = 1'b0;
  assign flt_src_func[CW_FAULT_BUS_TIMEOUT] = gate_timeout;
  assign flt_src_func[CW_FAULT_BUS_ERROR] = mst_fault_err;
  assign flt_src_func[CW_FAULT_RB_INTERRUPTED] = 1'b0;
  assign flt_src_func[CW_FAULT_ALARM_FATAL] = cmp_alarm_event;
  assign flt_src_func[CW_FAULT_SAFE_REQ] = 1'b0;

  // functional sources are ignored from the quiesce cycle until the reset ends, so
  // the asynchronous clear never reaches a power-on flop
  assign flt_src = (flt_src_func & {CW_FAULT_SRC_W{~func_quiesce}}) |
      ({{(CW_FAULT_SRC_W - 1) {1'b0}}, wdg_fault} << CW_FAULT_WATCHDOG);

  assign flt_src_ecc_addr = (|{itcm_err_corr, itcm_err_uncorr}) ?
      {CW_ITCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W], itcm_err_addr, {WORD_LSB{1'b0}}} :
      {CW_DTCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W], dtcm_err_addr, {WORD_LSB{1'b0}}};
  assign flt_src_bus_addr = gate_timeout ? gate_timeout_addr : mst_fault_addr;

  cw_fault u_fault (
      .clk               (clk),
      .por_n             (por_rst_n),
      .src_fault         (flt_src),
      .src_ecc_addr      (flt_src_ecc_addr),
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

  // outputs with no consumer in lockstep: hart 1 inputs, the second gate ports,
  // the recovery taps, the split and checkpoint settings, the comparator's own combined alarm
  // and the aggregator's halt and quiesce, which the safe-state output replaces
  wire unused_outputs = &{
    1'b0,
    irq_ext[1],
    irq_timer[1],
    irq_soft[1],
    debug_req[1],
    cmp_alarm_unit,
    flt_halt,
    flt_quiesce,
    itcm_undo_valid,
    itcm_undo_addr,
    itcm_undo_data,
    itcm_unwind_ready,
    dtcm_fetch_req_ready,
    dtcm_fetch_rsp_valid,
    dtcm_fetch_rsp_data,
    dtcm_fetch_rsp_err,
    dtcm_undo_valid,
    dtcm_undo_addr,
    dtcm_undo_data,
    dtcm_unwind_ready,
    gate_replay_mismatch,
    gate_rec_valid,
    gate_rec_done,
    gate_rec_addr,
    gate_rec_size,
    gate_rec_write,
    gate_rec_wdata,
    gate_rec_priv,
    gate_rec_rdata,
    gate_rec_err,
    gate_rec_tag,
    gate_rec_single,
    gate_rec_double,
    mst1_req_ready,
    mst1_rsp_valid,
    mst1_rsp_rdata,
    mst1_rsp_err,
    reg1_req_ready,
    reg1_rsp_valid,
    reg1_rsp_rdata,
    reg1_rsp_err,
    cfg_split,
    cfg_locked,
    cfg_boot_addr1,
    cfg_ckpt_interval
  };

  // the watchdog reaches the safe state on its own path, and the halt, the gate drop and the
  // master quiesce all follow this output, so none of them lags the pin by a cycle
  assign safe_state = flt_safe_state | wdg_safe;

endmodule
