`timescale 1ns / 1ps

module tb_cmp;

  `include "cw_params.vh"

  localparam FETCH_W = 33;
  localparam DATA_W = 104;
  localparam DEV_W = 101;
  localparam RETIRE_W = 302;
  localparam SIG_W = 64;
  localparam CKPT_W = 66;
  localparam STATUS_W = 5;
  localparam OUT_W = FETCH_W + DATA_W + DEV_W + RETIRE_W + SIG_W + CKPT_W + STATUS_W;
  localparam PERIOD_W = 32;
  localparam SELFTEST_STATUS_W = 32;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 256;

  reg clk;
  reg rst_n;

  // inputs
  reg cmp_mask;
  reg [FETCH_W-1:0] cmp_main_fetch;
  reg [FETCH_W-1:0] cmp_check_fetch;
  reg [DATA_W-1:0] cmp_main_data;
  reg [DATA_W-1:0] cmp_check_data;
  reg [DEV_W-1:0] cmp_main_dev;
  reg [DEV_W-1:0] cmp_check_dev;
  reg [RETIRE_W-1:0] cmp_main_retire;
  reg [RETIRE_W-1:0] cmp_check_retire;
  reg [SIG_W-1:0] cmp_main_sig;
  reg [SIG_W-1:0] cmp_check_sig;
  reg [CKPT_W-1:0] cmp_main_ckpt;
  reg [CKPT_W-1:0] cmp_check_ckpt;
  reg [STATUS_W-1:0] cmp_main_status;
  reg [STATUS_W-1:0] cmp_check_status;
  reg [PERIOD_W-1:0] cmp_selftest_period;
  reg cmp_triple;
  reg cmp_third_mask;
  reg [OUT_W-1:0] cmp_third_out;
  reg [OUT_W-1:0] cmp_check_out_d2;
  reg [OUT_W-1:0] cmp_main_out_d4;

  // outputs
  wire cmp_armed;
  wire cmp_rail_a;
  wire cmp_rail_b_n;
  wire cmp_alarm;
  wire cmp_window_a;
  wire cmp_window_b;
  wire cmp_pair_fault;
  wire cmp_selftest_fault;
  wire cmp_selftest_busy;
  wire [SELFTEST_STATUS_W-1:0] cmp_selftest_status;
  wire cmp_third_alarm;
  wire cmp_vote_main;
  wire cmp_vote_check;
  wire cmp_vote_split;

  cw_cmp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_mask(cmp_mask),
      .cmp_main_fetch(cmp_main_fetch),
      .cmp_check_fetch(cmp_check_fetch),
      .cmp_main_data(cmp_main_data),
      .cmp_check_data(cmp_check_data),
      .cmp_main_dev(cmp_main_dev),
      .cmp_check_dev(cmp_check_dev),
      .cmp_main_retire(cmp_main_retire),
      .cmp_check_retire(cmp_check_retire),
      .cmp_main_sig(cmp_main_sig),
      .cmp_check_sig(cmp_check_sig),
      .cmp_main_ckpt(cmp_main_ckpt),
      .cmp_check_ckpt(cmp_check_ckpt),
      .cmp_main_status(cmp_main_status),
      .cmp_check_status(cmp_check_status),
      .cmp_triple(cmp_triple),
      .cmp_third_mask(cmp_third_mask),
      .cmp_third_out(cmp_third_out),
      .cmp_check_out_d2(cmp_check_out_d2),
      .cmp_main_out_d4(cmp_main_out_d4),
      .cmp_selftest_period(cmp_selftest_period),
      .cmp_armed(cmp_armed),
      .cmp_rail_a(cmp_rail_a),
      .cmp_rail_b_n(cmp_rail_b_n),
      .cmp_alarm(cmp_alarm),
      .cmp_window_a(cmp_window_a),
      .cmp_window_b(cmp_window_b),
      .cmp_pair_fault(cmp_pair_fault),
      .cmp_third_alarm(cmp_third_alarm),
      .cmp_vote_main(cmp_vote_main),
      .cmp_vote_check(cmp_vote_check),
      .cmp_vote_split(cmp_vote_split),
      .cmp_selftest_fault(cmp_selftest_fault),
      .cmp_selftest_busy(cmp_selftest_busy),
      .cmp_selftest_status(cmp_selftest_status)
  );

  // every output
  wire [SELFTEST_STATUS_W+13-1:0] control = {
    cmp_third_alarm,
    cmp_vote_main,
    cmp_vote_check,
    cmp_vote_split,
    cmp_armed,
    cmp_rail_a,
    cmp_rail_b_n,
    cmp_alarm,
    cmp_window_a,
    cmp_window_b,
    cmp_pair_fault,
    cmp_selftest_fault,
    cmp_selftest_busy,
    cmp_selftest_status
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      cmp_mask = value;
      cmp_main_fetch = {FETCH_W{value}};
      cmp_check_fetch = {FETCH_W{value}};
      cmp_main_data = {DATA_W{value}};
      cmp_check_data = {DATA_W{value}};
      cmp_main_dev = {DEV_W{value}};
      cmp_check_dev = {DEV_W{value}};
      cmp_main_retire = {RETIRE_W{value}};
      cmp_check_retire = {RETIRE_W{value}};
      cmp_main_sig = {SIG_W{value}};
      cmp_check_sig = {SIG_W{value}};
      cmp_main_ckpt = {CKPT_W{value}};
      cmp_check_ckpt = {CKPT_W{value}};
      cmp_main_status = {STATUS_W{value}};
      cmp_check_status = {STATUS_W{value}};
      cmp_selftest_period = {PERIOD_W{value}};
      cmp_triple = value;
      cmp_third_mask = value;
      cmp_third_out = {OUT_W{value}};
      cmp_check_out_d2 = {OUT_W{value}};
      cmp_main_out_d4 = {OUT_W{value}};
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
  // inputs take their idle values, equal on both sides, one cycle before the
  // release, so the boot self-test runs on a clean compare.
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
        cmp_selftest_period = 32'd64;
        cmp_triple = 1'b1;
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_cmp PASS, every control output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_cmp FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
