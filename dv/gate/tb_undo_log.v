`timescale 1ns / 1ps

module tb_undo_log;

  `include "cw_params.vh"
  `include "cw_recovery.vh"

  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg rst_n;

  // inputs
  reg cfg_active;
  reg app_valid;
  reg [CW_TCM_WORD_ADDR_W-1:0] app_addr;
  reg [CW_TCM_DATA_W-1:0] app_data;
  reg free_valid;
  reg [CW_UNDO_POS_W-1:0] free_pos;
  reg unwind_start;
  reg unwind_stop;
  reg [CW_UNDO_POS_W-1:0] unwind_to;
  reg tcm_ready;

  // outputs
  wire app_ready;
  wire [CW_UNDO_POS_W-1:0] head;
  wire high;
  wire unwind_busy;
  wire unwind_done;
  wire tcm_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] tcm_addr;
  wire [CW_TCM_DATA_W-1:0] tcm_data;
  wire err_corr;
  wire err_uncorr;

  cw_undo_log u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_active(cfg_active),
      .app_valid(app_valid),
      .app_addr(app_addr),
      .app_data(app_data),
      .app_ready(app_ready),
      .head(head),
      .high(high),
      .free_valid(free_valid),
      .free_pos(free_pos),
      .unwind_start(unwind_start),
      .unwind_stop(unwind_stop),
      .unwind_to(unwind_to),
      .unwind_busy(unwind_busy),
      .unwind_done(unwind_done),
      .tcm_valid(tcm_valid),
      .tcm_addr(tcm_addr),
      .tcm_data(tcm_data),
      .tcm_ready(tcm_ready),
      .err_corr(err_corr),
      .err_uncorr(err_uncorr)
  );

  // control outputs and the log position
  wire [7+CW_UNDO_POS_W-1:0] control = {
    app_ready, high, unwind_busy, unwind_done, tcm_valid, err_corr, err_uncorr, head
  };

  // the unwind payload comes from the ram and is checked only while valid
  wire [CW_TCM_WORD_ADDR_W+CW_TCM_DATA_W-1:0] payload = {tcm_addr, tcm_data};

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      cfg_active = value;
      app_valid = value;
      app_addr = {CW_TCM_WORD_ADDR_W{value}};
      app_data = {CW_TCM_DATA_W{value}};
      free_valid = value;
      free_pos = {CW_UNDO_POS_W{value}};
      unwind_start = value;
      unwind_stop = value;
      unwind_to = {CW_UNDO_POS_W{value}};
      tcm_ready = value;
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
      if (tcm_valid === 1'b1 && ^payload === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d unwind payload unknown: %b", phase, cycle, payload);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop and ram word starts at x and every input is x until reset is
  // asserted. The inputs take their idle values one cycle before the release.
  initial begin
    errors = 0;
    clk = 1'b0;
    rst_n = 1'bx;
    set_inputs(1'bx);
    repeat (2) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-xstart: control outputs known before reset, the netlist did not start from x");
      errors = errors + 1;
    end

    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES - 1) begin
        set_inputs(1'b0);
        cfg_active = 1'b1;
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display(
          "gate-xstart: cw_undo_log PASS, every control output known for %0d cycles after reset",
          RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_undo_log FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
