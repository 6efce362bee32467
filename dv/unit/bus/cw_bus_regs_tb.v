module cw_bus_regs_tb (
    clk,
    por_n,
    rst_n,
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
    reg0_req_valid,
    reg0_req_ready,
    reg0_req_addr,
    reg0_req_write,
    reg0_req_wdata,
    reg0_rsp_valid,
    reg0_rsp_rdata,
    reg0_rsp_err,
    reg1_req_valid,
    reg1_req_ready,
    reg1_req_addr,
    reg1_req_write,
    reg1_req_wdata,
    reg1_rsp_valid,
    reg1_rsp_rdata,
    reg1_rsp_err,
    stat_init_done,
    stat_ckpt_valid,
    stat_ckpt_hold,
    stat_recovery_valid,
    stat_recovery_cycles,
    stat_forward,
    stat_forward_event,
    stat_forward_minority,
    stat_fallback_event,
    stat_forward_fallback,
    src_fault,
    src_ecc_addr,
    src_bus_addr,
    cfg_run,
    cfg_split,
    cfg_triple,
    cfg_boot_addr,
    cfg_ckpt_interval,
    cfg_bus_timeout,
    cfg_ecc_inject,
    fault_irq,
    err_pin,
    safe_state,
    wdg_safe
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire por_n;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CW_APB_ADDR_W-1:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire apb_pready;
  output wire [31:0] apb_prdata;
  output wire apb_pslverr;

  output wire win_req_valid;
  input wire win_req_ready;
  output wire win_req_write;
  output wire win_req_tcm;
  output wire [15:2] win_req_addr;
  output wire [31:0] win_req_wdata;
  output wire [3:0] win_req_strb;
  output wire [1:0] win_req_inject;
  input wire win_rsp_valid;
  input wire [31:0] win_rsp_rdata;
  input wire win_rsp_err;

  input wire reg0_req_valid;
  output wire reg0_req_ready;
  input wire [CW_REG_OFFSET_W-1:0] reg0_req_addr;
  input wire reg0_req_write;
  input wire [31:0] reg0_req_wdata;
  output wire reg0_rsp_valid;
  output wire [31:0] reg0_rsp_rdata;
  output wire reg0_rsp_err;

  input wire reg1_req_valid;
  output wire reg1_req_ready;
  input wire [CW_REG_OFFSET_W-1:0] reg1_req_addr;
  input wire reg1_req_write;
  input wire [31:0] reg1_req_wdata;
  output wire reg1_rsp_valid;
  output wire [31:0] reg1_rsp_rdata;
  output wire reg1_rsp_err;

  input wire stat_init_done;
  input wire stat_ckpt_valid;
  input wire stat_ckpt_hold;
  input wire stat_recovery_valid;
  input wire [31:0] stat_recovery_cycles;
  input wire stat_forward;
  input wire stat_forward_event;
  input wire [CW_FORWARD_MINORITY_W-1:0] stat_forward_minority;
  input wire stat_fallback_event;
  input wire [CW_FORWARD_FALLBACK_W-1:0] stat_forward_fallback;
  input wire [CW_FAULT_SRC_W-1:0] src_fault;
  input wire [CW_ADDR_W-1:0] src_ecc_addr;
  input wire [CW_ADDR_W-1:0] src_bus_addr;

  output wire cfg_run;
  output wire cfg_split;
  output wire cfg_triple;
  output wire [CW_ADDR_W-1:0] cfg_boot_addr;
  output wire [31:0] cfg_ckpt_interval;
  output wire [31:0] cfg_bus_timeout;
  output wire [1:0] cfg_ecc_inject;
  output wire fault_irq;
  output wire err_pin;
  output wire safe_state;
  output wire wdg_safe;

  wire apb_reg_valid;
  wire apb_reg_write;
  wire [CW_REG_OFFSET_W-1:0] apb_reg_addr;
  wire [31:0] apb_reg_wdata;
  wire [3:0] apb_reg_strb;
  wire [31:0] apb_reg_rdata;
  wire apb_reg_err;
  wire win_inject_clear;

  wire [CW_FAULT_SRC_W-1:0] flt_status;
  wire [CW_FAULT_SRC_W-1:0] flt_first;
  wire [31:0] flt_alarm_count;
  wire [31:0] flt_rollback_count;
  wire [31:0] flt_corr_count;
  wire [CW_ADDR_W-1:0] flt_ecc_addr;
  wire [CW_ADDR_W-1:0] flt_bus_addr;
  wire [CW_FAULT_SRC_W-1:0] flt_clear;
  wire flt_ack;
  wire flt_safe_req;
  wire flt_halt;
  wire flt_quiesce;
  wire fault_safe;
  wire wdg_kick;
  wire wdg_fault;

  wire cfg_scrub_en;
  wire cfg_locked;
  wire [CW_ADDR_W-1:0] cfg_boot_addr1;
  wire [CW_ADDR_W-1:0] cfg_debug_addr;
  wire [31:0] cfg_scrub_interval;
  wire cfg_wdg_en;
  wire [31:0] cfg_wdg_min;
  wire [31:0] cfg_wdg_max;
  wire [31:0] cfg_react_timeout;
  wire [31:0] cfg_errpin_period;
  wire [1:0] cfg_irq_en;
  wire [31:0] cfg_selftest_period;

  wire [CW_FAULT_SRC_W-1:0] src_all;

  // watchdog expiry joins the fault sources, its safe state also has its own path
  assign src_all = src_fault | ({{(CW_FAULT_SRC_W - 1) {1'b0}}, wdg_fault} << CW_FAULT_WATCHDOG);
  assign safe_state = fault_safe || wdg_safe;

  cw_apb_slave u_apb (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .apb_reg_valid(apb_reg_valid),
      .apb_reg_write(apb_reg_write),
      .apb_reg_addr(apb_reg_addr),
      .apb_reg_wdata(apb_reg_wdata),
      .apb_reg_strb(apb_reg_strb),
      .apb_reg_rdata(apb_reg_rdata),
      .apb_reg_err(apb_reg_err),
      .cfg_run(cfg_run),
      .cfg_ecc_inject(cfg_ecc_inject),
      .stat_init_done(stat_init_done),
      .win_inject_clear(win_inject_clear),
      .win_req_valid(win_req_valid),
      .win_req_ready(win_req_ready),
      .win_req_write(win_req_write),
      .win_req_tcm(win_req_tcm),
      .win_req_addr(win_req_addr),
      .win_req_wdata(win_req_wdata),
      .win_req_strb(win_req_strb),
      .win_req_inject(win_req_inject),
      .win_rsp_valid(win_rsp_valid),
      .win_rsp_rdata(win_rsp_rdata),
      .win_rsp_err(win_rsp_err)
  );

  cw_regs u_regs (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .apb_reg_valid(apb_reg_valid),
      .apb_reg_write(apb_reg_write),
      .apb_reg_addr(apb_reg_addr),
      .apb_reg_wdata(apb_reg_wdata),
      .apb_reg_strb(apb_reg_strb),
      .apb_reg_rdata(apb_reg_rdata),
      .apb_reg_err(apb_reg_err),
      .reg0_req_valid(reg0_req_valid),
      .reg0_req_ready(reg0_req_ready),
      .reg0_req_addr(reg0_req_addr),
      .reg0_req_write(reg0_req_write),
      .reg0_req_wdata(reg0_req_wdata),
      .reg0_rsp_valid(reg0_rsp_valid),
      .reg0_rsp_rdata(reg0_rsp_rdata),
      .reg0_rsp_err(reg0_rsp_err),
      .reg1_req_valid(reg1_req_valid),
      .reg1_req_ready(reg1_req_ready),
      .reg1_req_addr(reg1_req_addr),
      .reg1_req_write(reg1_req_write),
      .reg1_req_wdata(reg1_req_wdata),
      .reg1_rsp_valid(reg1_rsp_valid),
      .reg1_rsp_rdata(reg1_rsp_rdata),
      .reg1_rsp_err(reg1_rsp_err),
      .stat_init_done(stat_init_done),
      .stat_rollback(1'b0),
      .stat_replay(1'b0),
      .stat_safe_state(safe_state),
      .stat_selftest_busy(1'b0),
      .stat_ckpt_valid(stat_ckpt_valid),
      .stat_ckpt_hold(stat_ckpt_hold),
      .stat_recovery_valid(stat_recovery_valid),
      .stat_recovery_cycles(stat_recovery_cycles),
      .stat_selftest_valid(1'b0),
      .stat_selftest_value(32'd0),
      .stat_forward(stat_forward),
      .stat_forward_event(stat_forward_event),
      .stat_forward_minority(stat_forward_minority),
      .stat_fallback_event(stat_fallback_event),
      .stat_forward_fallback(stat_forward_fallback),
      .flt_status(flt_status),
      .flt_first(flt_first),
      .flt_alarm_count(flt_alarm_count),
      .flt_rollback_count(flt_rollback_count),
      .flt_corr_count(flt_corr_count),
      .flt_ecc_addr(flt_ecc_addr),
      .flt_bus_addr(flt_bus_addr),
      .flt_clear(flt_clear),
      .flt_ack(flt_ack),
      .flt_safe_req(flt_safe_req),
      .wdg_kick(wdg_kick),
      .win_inject_clear(win_inject_clear),
      .cfg_run(cfg_run),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_split(cfg_split),
      .cfg_triple(cfg_triple),
      .cfg_locked(cfg_locked),
      .cfg_boot_addr(cfg_boot_addr),
      .cfg_boot_addr1(cfg_boot_addr1),
      .cfg_debug_addr(cfg_debug_addr),
      .cfg_ckpt_interval(cfg_ckpt_interval),
      .cfg_bus_timeout(cfg_bus_timeout),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_wdg_en(cfg_wdg_en),
      .cfg_wdg_min(cfg_wdg_min),
      .cfg_wdg_max(cfg_wdg_max),
      .cfg_react_timeout(cfg_react_timeout),
      .cfg_errpin_period(cfg_errpin_period),
      .cfg_irq_en(cfg_irq_en),
      .cfg_selftest_period(cfg_selftest_period),
      .cfg_ecc_inject(cfg_ecc_inject)
  );

  cw_fault u_fault (
      .clk(clk),
      .por_n(por_n),
      .src_fault(src_all),
      .src_ecc_addr(src_ecc_addr),
      .src_bus_addr(src_bus_addr),
      .cfg_run(cfg_run),
      .cfg_irq_en(cfg_irq_en),
      .cfg_react_timeout(cfg_react_timeout),
      .cfg_errpin_period(cfg_errpin_period),
      .flt_clear(flt_clear),
      .flt_ack(flt_ack),
      .flt_safe_req(flt_safe_req),
      .flt_status(flt_status),
      .flt_first(flt_first),
      .flt_alarm_count(flt_alarm_count),
      .flt_rollback_count(flt_rollback_count),
      .flt_corr_count(flt_corr_count),
      .flt_ecc_addr(flt_ecc_addr),
      .flt_bus_addr(flt_bus_addr),
      .flt_halt(flt_halt),
      .flt_quiesce(flt_quiesce),
      .fault_irq(fault_irq),
      .err_pin(err_pin),
      .safe_state(fault_safe)
  );

  cw_wdg u_wdg (
      .clk(clk),
      .por_n(por_n),
      .cfg_run(cfg_run),
      .cfg_wdg_en(cfg_wdg_en),
      .cfg_wdg_min(cfg_wdg_min),
      .cfg_wdg_max(cfg_wdg_max),
      .wdg_kick(wdg_kick),
      .wdg_fault(wdg_fault),
      .wdg_safe(wdg_safe)
  );

endmodule
