`timescale 1ns / 1ps

module tb_fault;

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"

  localparam DATA_W = 32;
  localparam IRQ_EN_W = 2;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg por_n;

  // inputs
  reg [CW_FAULT_SRC_W-1:0] src_fault;
  reg [CW_ADDR_W-1:0] src_ecc_addr;
  reg [CW_ADDR_W-1:0] src_bus_addr;
  reg cfg_run;
  reg [IRQ_EN_W-1:0] cfg_irq_en;
  reg [DATA_W-1:0] cfg_react_timeout;
  reg [DATA_W-1:0] cfg_errpin_period;
  reg [CW_FAULT_SRC_W-1:0] flt_clear;
  reg flt_ack;
  reg flt_safe_req;

  // outputs
  wire [CW_FAULT_SRC_W-1:0] flt_status;
  wire [CW_FAULT_SRC_W-1:0] flt_first;
  wire [DATA_W-1:0] flt_alarm_count;
  wire [DATA_W-1:0] flt_rollback_count;
  wire [DATA_W-1:0] flt_corr_count;
  wire [CW_ADDR_W-1:0] flt_ecc_addr;
  wire [CW_ADDR_W-1:0] flt_bus_addr;
  wire flt_halt;
  wire flt_quiesce;
  wire fault_irq;
  wire err_pin;
  wire safe_state;

  cw_fault u_dut (
      .clk(clk),
      .por_n(por_n),
      .src_fault(src_fault),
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
      .safe_state(safe_state)
  );

  // every output is reset with the power-on domain
  wire [CW_FAULT_SRC_W+CW_FAULT_SRC_W+DATA_W+DATA_W+DATA_W+CW_ADDR_W+CW_ADDR_W+5-1:0] control = {
    flt_status,
    flt_first,
    flt_alarm_count,
    flt_rollback_count,
    flt_corr_count,
    flt_ecc_addr,
    flt_bus_addr,
    flt_halt,
    flt_quiesce,
    fault_irq,
    err_pin,
    safe_state
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      src_fault = {CW_FAULT_SRC_W{value}};
      src_ecc_addr = {CW_ADDR_W{value}};
      src_bus_addr = {CW_ADDR_W{value}};
      cfg_run = value;
      cfg_irq_en = {IRQ_EN_W{value}};
      cfg_react_timeout = {DATA_W{value}};
      cfg_errpin_period = {DATA_W{value}};
      flt_clear = {CW_FAULT_SRC_W{value}};
      flt_ack = value;
      flt_safe_req = value;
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
    end
  endtask

  // Every flop starts at x and every input is x until reset is asserted. The
  // inputs take their idle values one cycle before the release.
  initial begin
    errors = 0;
    clk = 1'b0;
    por_n = 1'bx;
    set_inputs(1'bx);
    repeat (2) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-xstart: control outputs known before reset, the netlist did not start from x");
      errors = errors + 1;
    end

    por_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES - 1) begin
        set_inputs(1'b0);
        cfg_run = 1'b1;
        cfg_errpin_period = 32'd8;
        cfg_react_timeout = 32'd1024;
      end
    end

    por_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_fault PASS, every control output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_fault FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
