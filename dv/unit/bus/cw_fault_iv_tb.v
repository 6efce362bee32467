`timescale 1ns / 1ps

// event-driven check of the fault classes, run in Icarus
module cw_fault_iv_tb;

  `include "cw_params.vh"
  `include "cw_fault.vh"

  localparam DATA_W = 32;

  reg clk;
  reg por_n;
  reg [CW_FAULT_SRC_W-1:0] src_fault;
  integer source;
  integer errors;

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
  wire [CW_FAULT_CLASS_W-1:0] source_class;

  cw_fault u_fault (
      .clk               (clk),
      .por_n             (por_n),
      .src_fault         (src_fault),
      .src_ecc_addr      ({CW_ADDR_W{1'b0}}),
      .src_bus_addr      ({CW_ADDR_W{1'b0}}),
      .cfg_run           (1'b0),
      .cfg_irq_en        (2'b11),
      .cfg_react_timeout (32'd100),
      .cfg_errpin_period (32'd4),
      .flt_clear         ({CW_FAULT_SRC_W{1'b0}}),
      .flt_ack           (1'b0),
      .flt_safe_req      (1'b0),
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
      .safe_state        (safe_state)
  );

  assign source_class = CW_FAULT_CLASS_MAP[2*source+:2];

  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // one report per source after a power-on reset, checked one cycle later
  always begin : stimulus
    errors = 0;
    src_fault = {CW_FAULT_SRC_W{1'b0}};
    for (source = 0; source < CW_FAULT_SRC_W; source = source + 1) begin
      por_n = 1'b0;
      repeat (2) @(negedge clk);
      por_n = 1'b1;
      @(negedge clk);
      src_fault = {{(CW_FAULT_SRC_W - 1) {1'b0}}, 1'b1} << source;
      @(negedge clk);
      src_fault = {CW_FAULT_SRC_W{1'b0}};
      if (safe_state !== (source_class == CW_CLASS_FATAL)) begin
        $display("  [fatal_fault_safe_state] source %0d safe_state %b", source, safe_state);
        errors = errors + 1;
      end
      if (fault_irq !== ((source_class == CW_CLASS_CORRECTED) ||
          (source_class == CW_CLASS_RECOVERED))) begin
        $display("  [fatal_fault_safe_state] source %0d fault_irq %b", source, fault_irq);
        errors = errors + 1;
      end
    end
    if (errors == 0) begin
      $display("PASS fatal_fault_safe_state");
      $display("iv_fault: 1 passed, 0 failed");
    end else begin
      $display("FAIL fatal_fault_safe_state (%0d mismatches)", errors);
      $display("iv_fault: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
