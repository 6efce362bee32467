`timescale 1ns / 1ps

module tb_regs;

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_recovery.vh"
  `include "cw_fault.vh"

  localparam DATA_W = 32;
  localparam STRB_W = 4;
  localparam IRQ_EN_W = 2;
  localparam INJECT_W = 2;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg por_n;
  reg rst_n;

  // inputs
  reg apb_reg_valid;
  reg apb_reg_write;
  reg [CW_REG_OFFSET_W-1:0] apb_reg_addr;
  reg [DATA_W-1:0] apb_reg_wdata;
  reg [STRB_W-1:0] apb_reg_strb;
  reg reg0_req_valid;
  reg [CW_REG_OFFSET_W-1:0] reg0_req_addr;
  reg reg0_req_write;
  reg [DATA_W-1:0] reg0_req_wdata;
  reg reg1_req_valid;
  reg [CW_REG_OFFSET_W-1:0] reg1_req_addr;
  reg reg1_req_write;
  reg [DATA_W-1:0] reg1_req_wdata;
  reg stat_init_done;
  reg stat_rollback;
  reg stat_replay;
  reg stat_safe_state;
  reg stat_selftest_busy;
  reg stat_ckpt_valid;
  reg stat_ckpt_hold;
  reg stat_recovery_valid;
  reg [DATA_W-1:0] stat_recovery_cycles;
  reg stat_selftest_valid;
  reg [DATA_W-1:0] stat_selftest_value;
  reg stat_forward;
  reg stat_forward_event;
  reg [CW_FORWARD_MINORITY_W-1:0] stat_forward_minority;
  reg stat_fallback_event;
  reg [CW_FORWARD_FALLBACK_W-1:0] stat_forward_fallback;
  reg [CW_FAULT_SRC_W-1:0] flt_status;
  reg [CW_FAULT_SRC_W-1:0] flt_first;
  reg [DATA_W-1:0] flt_alarm_count;
  reg [DATA_W-1:0] flt_rollback_count;
  reg [DATA_W-1:0] flt_corr_count;
  reg [CW_ADDR_W-1:0] flt_ecc_addr;
  reg [CW_ADDR_W-1:0] flt_bus_addr;
  reg win_inject_clear;

  // outputs
  wire [DATA_W-1:0] apb_reg_rdata;
  wire apb_reg_err;
  wire reg0_req_ready;
  wire reg0_rsp_valid;
  wire [DATA_W-1:0] reg0_rsp_rdata;
  wire reg0_rsp_err;
  wire reg1_req_ready;
  wire reg1_rsp_valid;
  wire [DATA_W-1:0] reg1_rsp_rdata;
  wire reg1_rsp_err;
  wire [CW_FAULT_SRC_W-1:0] flt_clear;
  wire flt_ack;
  wire flt_safe_req;
  wire wdg_kick;
  wire cfg_run;
  wire cfg_scrub_en;
  wire cfg_split;
  wire cfg_triple;
  wire cfg_locked;
  wire [CW_ADDR_W-1:0] cfg_boot_addr;
  wire [CW_ADDR_W-1:0] cfg_boot_addr1;
  wire [CW_ADDR_W-1:0] cfg_debug_addr;
  wire [DATA_W-1:0] cfg_ckpt_interval;
  wire [DATA_W-1:0] cfg_bus_timeout;
  wire [DATA_W-1:0] cfg_scrub_interval;
  wire cfg_wdg_en;
  wire [DATA_W-1:0] cfg_wdg_min;
  wire [DATA_W-1:0] cfg_wdg_max;
  wire [DATA_W-1:0] cfg_react_timeout;
  wire [DATA_W-1:0] cfg_errpin_period;
  wire [IRQ_EN_W-1:0] cfg_irq_en;
  wire [DATA_W-1:0] cfg_selftest_period;
  wire [INJECT_W-1:0] cfg_ecc_inject;

  cw_regs u_dut (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .apb_reg_valid(apb_reg_valid),
      .apb_reg_write(apb_reg_write),
      .apb_reg_addr(apb_reg_addr),
      .apb_reg_wdata(apb_reg_wdata),
      .apb_reg_strb(apb_reg_strb),
      .reg0_req_valid(reg0_req_valid),
      .reg0_req_addr(reg0_req_addr),
      .reg0_req_write(reg0_req_write),
      .reg0_req_wdata(reg0_req_wdata),
      .reg1_req_valid(reg1_req_valid),
      .reg1_req_addr(reg1_req_addr),
      .reg1_req_write(reg1_req_write),
      .reg1_req_wdata(reg1_req_wdata),
      .stat_init_done(stat_init_done),
      .stat_rollback(stat_rollback),
      .stat_replay(stat_replay),
      .stat_safe_state(stat_safe_state),
      .stat_selftest_busy(stat_selftest_busy),
      .stat_ckpt_valid(stat_ckpt_valid),
      .stat_ckpt_hold(stat_ckpt_hold),
      .stat_recovery_valid(stat_recovery_valid),
      .stat_recovery_cycles(stat_recovery_cycles),
      .stat_selftest_valid(stat_selftest_valid),
      .stat_selftest_value(stat_selftest_value),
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
      .win_inject_clear(win_inject_clear),
      .apb_reg_rdata(apb_reg_rdata),
      .apb_reg_err(apb_reg_err),
      .reg0_req_ready(reg0_req_ready),
      .reg0_rsp_valid(reg0_rsp_valid),
      .reg0_rsp_rdata(reg0_rsp_rdata),
      .reg0_rsp_err(reg0_rsp_err),
      .reg1_req_ready(reg1_req_ready),
      .reg1_rsp_valid(reg1_rsp_valid),
      .reg1_rsp_rdata(reg1_rsp_rdata),
      .reg1_rsp_err(reg1_rsp_err),
      .flt_clear(flt_clear),
      .flt_ack(flt_ack),
      .flt_safe_req(flt_safe_req),
      .wdg_kick(wdg_kick),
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

  // handshakes, the configuration and the apb read of address zero
  wire [DATA_W+CW_FAULT_SRC_W+CW_ADDR_W+CW_ADDR_W+CW_ADDR_W+DATA_W+DATA_W+DATA_W+DATA_W+DATA_W+DATA_W+DATA_W+IRQ_EN_W+DATA_W+INJECT_W+16-1:0] control = {
    apb_reg_rdata,
    apb_reg_err,
    reg0_req_ready,
    reg0_rsp_valid,
    reg0_rsp_err,
    reg1_req_ready,
    reg1_rsp_valid,
    reg1_rsp_err,
    flt_clear,
    flt_ack,
    flt_safe_req,
    wdg_kick,
    cfg_run,
    cfg_scrub_en,
    cfg_split,
    cfg_triple,
    cfg_locked,
    cfg_boot_addr,
    cfg_boot_addr1,
    cfg_debug_addr,
    cfg_ckpt_interval,
    cfg_bus_timeout,
    cfg_scrub_interval,
    cfg_wdg_en,
    cfg_wdg_min,
    cfg_wdg_max,
    cfg_react_timeout,
    cfg_errpin_period,
    cfg_irq_en,
    cfg_selftest_period,
    cfg_ecc_inject
  };

  // read data, checked only while its valid is high
  wire [DATA_W-1:0] response0 = reg0_rsp_rdata;
  wire [DATA_W-1:0] response1 = reg1_rsp_rdata;

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      apb_reg_valid = value;
      apb_reg_write = value;
      apb_reg_addr = {CW_REG_OFFSET_W{value}};
      apb_reg_wdata = {DATA_W{value}};
      apb_reg_strb = {STRB_W{value}};
      reg0_req_valid = value;
      reg0_req_addr = {CW_REG_OFFSET_W{value}};
      reg0_req_write = value;
      reg0_req_wdata = {DATA_W{value}};
      reg1_req_valid = value;
      reg1_req_addr = {CW_REG_OFFSET_W{value}};
      reg1_req_write = value;
      reg1_req_wdata = {DATA_W{value}};
      stat_init_done = value;
      stat_rollback = value;
      stat_replay = value;
      stat_safe_state = value;
      stat_selftest_busy = value;
      stat_ckpt_valid = value;
      stat_ckpt_hold = value;
      stat_recovery_valid = value;
      stat_recovery_cycles = {DATA_W{value}};
      stat_selftest_valid = value;
      stat_selftest_value = {DATA_W{value}};
      stat_forward = value;
      stat_forward_event = value;
      stat_forward_minority = {CW_FORWARD_MINORITY_W{value}};
      stat_fallback_event = value;
      stat_forward_fallback = {CW_FORWARD_FALLBACK_W{value}};
      flt_status = {CW_FAULT_SRC_W{value}};
      flt_first = {CW_FAULT_SRC_W{value}};
      flt_alarm_count = {DATA_W{value}};
      flt_rollback_count = {DATA_W{value}};
      flt_corr_count = {DATA_W{value}};
      flt_ecc_addr = {CW_ADDR_W{value}};
      flt_bus_addr = {CW_ADDR_W{value}};
      win_inject_clear = value;
    end
  endtask

  integer cycle;
  integer errors;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^control === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d control outputs unknown: %b", phase, cycle, control);
        errors = errors + 1;
      end
      if (reg0_rsp_valid === 1'b1 && ^response0 === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d response0 unknown: %b", phase, cycle, response0);
        errors = errors + 1;
      end
      if (reg1_rsp_valid === 1'b1 && ^response1 === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d response1 unknown: %b", phase, cycle, response1);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop starts at x and every input is x until both resets are asserted.
  // The inputs take their idle values one cycle before the release.
  initial begin
    errors = 0;
    clk = 1'b0;
    por_n = 1'bx;
    rst_n = 1'bx;
    set_inputs(1'bx);
    repeat (2) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-xstart: control outputs known before reset, the netlist did not start from x");
      errors = errors + 1;
    end

    por_n = 1'b0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES - 1) begin
        set_inputs(1'b0);
      end
    end

    por_n = 1'b1;
    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_regs PASS, every control output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_regs FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
