`timescale 1ns / 1ps

module tb_gate;

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  localparam TAG_W = 8;
  localparam REG_DATA_W = 32;
  localparam TIMER_W = 32;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg rst_n;

  // inputs
  reg [TIMER_W-1:0] cfg_bus_timeout;
  reg cfg_split;
  reg cmp_armed;
  reg cmp_alarm;
  reg gate_drop;
  reg dev_req_valid;
  reg [CW_ADDR_W-1:0] dev_req_addr;
  reg [CW_SIZE_W-1:0] dev_req_size;
  reg dev_req_write;
  reg [CW_XLEN-1:0] dev_req_wdata;
  reg dev_req_priv;
  reg gate_ckpt_done;
  reg [TAG_W-1:0] gate_ckpt_tag;
  reg gate_replay_arm;
  reg [TAG_W-1:0] gate_replay_tag;
  reg gate_rec_retire;
  reg reg_req_ready;
  reg reg_rsp_valid;
  reg [REG_DATA_W-1:0] reg_rsp_rdata;
  reg reg_rsp_err;
  reg mst_req_ready;
  reg mst_req_blocked;
  reg mst_rsp_valid;
  reg [CW_XLEN-1:0] mst_rsp_rdata;
  reg mst_rsp_err;

  // outputs
  wire mst_stale;
  wire dev_rsp_valid;
  wire [CW_XLEN-1:0] dev_rsp_rdata;
  wire dev_rsp_err;
  wire gate_ckpt_req;
  wire gate_replay_armed;
  wire gate_wait_split;
  wire gate_wait_due;
  wire gate_ckpt_taken;
  wire gate_rsp_busy;
  wire gate_replay_mismatch;
  wire gate_ckpt_wait;
  wire gate_dev_parked;
  wire rec_valid;
  wire rec_done;
  wire [CW_ADDR_W-1:0] rec_addr;
  wire [CW_SIZE_W-1:0] rec_size;
  wire rec_write;
  wire [CW_XLEN-1:0] rec_wdata;
  wire rec_priv;
  wire [CW_XLEN-1:0] rec_rdata;
  wire rec_err;
  wire [TAG_W-1:0] rec_tag;
  wire [CW_REC_WORDS-1:0] rec_single;
  wire [CW_REC_WORDS-1:0] rec_double;
  wire reg_req_valid;
  wire [CW_REG_OFFSET_W-1:0] reg_req_addr;
  wire reg_req_write;
  wire [REG_DATA_W-1:0] reg_req_wdata;
  wire mst_req_valid;
  wire [CW_ADDR_W-1:0] mst_req_addr;
  wire [CW_SIZE_W-1:0] mst_req_size;
  wire mst_req_write;
  wire [CW_XLEN-1:0] mst_req_wdata;
  wire mst_req_priv;
  wire gate_timeout;
  wire [CW_ADDR_W-1:0] gate_timeout_addr;

  cw_gate u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_timeout(cfg_bus_timeout),
      .cfg_split(cfg_split),
      .cmp_armed(cmp_armed),
      .cmp_alarm(cmp_alarm),
      .gate_drop(gate_drop),
      .dev_req_valid(dev_req_valid),
      .dev_req_addr(dev_req_addr),
      .dev_req_size(dev_req_size),
      .dev_req_write(dev_req_write),
      .dev_req_wdata(dev_req_wdata),
      .dev_req_priv(dev_req_priv),
      .dev_rsp_valid(dev_rsp_valid),
      .dev_rsp_rdata(dev_rsp_rdata),
      .dev_rsp_err(dev_rsp_err),
      .gate_ckpt_req(gate_ckpt_req),
      .gate_ckpt_done(gate_ckpt_done),
      .gate_ckpt_tag(gate_ckpt_tag),
      .gate_replay_arm(gate_replay_arm),
      .gate_replay_tag(gate_replay_tag),
      .gate_replay_armed(gate_replay_armed),
      .gate_wait_split(gate_wait_split),
      .gate_wait_due(gate_wait_due),
      .gate_ckpt_taken(gate_ckpt_taken),
      .gate_rsp_busy(gate_rsp_busy),
      .gate_replay_mismatch(gate_replay_mismatch),
      .gate_ckpt_wait(gate_ckpt_wait),
      .gate_dev_parked(gate_dev_parked),
      .gate_rec_retire(gate_rec_retire),
      .rec_valid(rec_valid),
      .rec_done(rec_done),
      .rec_addr(rec_addr),
      .rec_size(rec_size),
      .rec_write(rec_write),
      .rec_wdata(rec_wdata),
      .rec_priv(rec_priv),
      .rec_rdata(rec_rdata),
      .rec_err(rec_err),
      .rec_tag(rec_tag),
      .rec_single(rec_single),
      .rec_double(rec_double),
      .reg_req_valid(reg_req_valid),
      .reg_req_ready(reg_req_ready),
      .reg_req_addr(reg_req_addr),
      .reg_req_write(reg_req_write),
      .reg_req_wdata(reg_req_wdata),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp_rdata(reg_rsp_rdata),
      .reg_rsp_err(reg_rsp_err),
      .mst_req_valid(mst_req_valid),
      .mst_req_ready(mst_req_ready),
      .mst_req_blocked(mst_req_blocked),
      .mst_req_addr(mst_req_addr),
      .mst_req_size(mst_req_size),
      .mst_req_write(mst_req_write),
      .mst_req_wdata(mst_req_wdata),
      .mst_req_priv(mst_req_priv),
      .mst_rsp_valid(mst_rsp_valid),
      .mst_rsp_rdata(mst_rsp_rdata),
      .mst_rsp_err(mst_rsp_err),
      .gate_timeout(gate_timeout),
      .mst_stale(mst_stale),
      .gate_timeout_addr(gate_timeout_addr)
  );

  // control outputs
  wire [25:0] control = {
    dev_rsp_valid,
    dev_rsp_err,
    gate_ckpt_req,
    gate_replay_armed,
    gate_wait_split,
    gate_wait_due,
    gate_ckpt_taken,
    gate_rsp_busy,
    gate_replay_mismatch,
    gate_ckpt_wait,
    gate_dev_parked,
    rec_valid,
    rec_done,
    rec_single,
    rec_double,
    reg_req_valid,
    mst_req_valid,
    gate_timeout,
    mst_stale,
    rec_err
  };

  // payload fields, checked only while their valid is high
  wire [CW_ADDR_W+CW_SIZE_W+2*CW_XLEN+TAG_W+1:0] record = {
    rec_addr, rec_size, rec_write, rec_wdata, rec_priv, rec_rdata, rec_tag
  };
  wire [CW_REG_OFFSET_W+REG_DATA_W:0] register = {reg_req_addr, reg_req_write, reg_req_wdata};
  wire [CW_ADDR_W+CW_SIZE_W+CW_XLEN+1:0] master = {
    mst_req_addr, mst_req_size, mst_req_write, mst_req_wdata, mst_req_priv
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      cfg_bus_timeout = {TIMER_W{value}};
      cfg_split = value;
      cmp_armed = value;
      cmp_alarm = value;
      gate_drop = value;
      dev_req_valid = value;
      dev_req_addr = {CW_ADDR_W{value}};
      dev_req_size = {CW_SIZE_W{value}};
      dev_req_write = value;
      dev_req_wdata = {CW_XLEN{value}};
      dev_req_priv = value;
      gate_ckpt_done = value;
      gate_ckpt_tag = {TAG_W{value}};
      gate_replay_arm = value;
      gate_replay_tag = {TAG_W{value}};
      gate_rec_retire = value;
      reg_req_ready = value;
      reg_rsp_valid = value;
      reg_rsp_rdata = {REG_DATA_W{value}};
      reg_rsp_err = value;
      mst_req_ready = value;
      mst_req_blocked = value;
      mst_rsp_valid = value;
      mst_rsp_rdata = {CW_XLEN{value}};
      mst_rsp_err = value;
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
      if (^dev_rsp_rdata === 1'bx && dev_rsp_valid === 1'b1) begin
        $display("gate-xstart: %0s cycle %0d response data unknown", phase, cycle);
        errors = errors + 1;
      end
      if (^record === 1'bx && rec_valid === 1'b1) begin
        $display("gate-xstart: %0s cycle %0d record unknown: %b", phase, cycle, record);
        errors = errors + 1;
      end
      if (^register === 1'bx && reg_req_valid === 1'b1) begin
        $display("gate-xstart: %0s cycle %0d register request unknown", phase, cycle);
        errors = errors + 1;
      end
      if (^master === 1'bx && mst_req_valid === 1'b1) begin
        $display("gate-xstart: %0s cycle %0d master request unknown", phase, cycle);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop starts at x and every input is x until reset is asserted. The
  // inputs take their idle values one cycle before the release.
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
        cfg_bus_timeout = 32'd1024;
        cmp_armed = 1'b1;
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_gate PASS, every control output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_gate FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
