`timescale 1ns / 1ps

module tb_tcm;

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 2600;

  reg clk;
  reg por_rst_n;
  reg rst_n;

  // inputs
  reg cfg_split;
  reg quiesce;
  reg fetch_req_valid;
  reg [CW_TCM_WORD_ADDR_W-1:0] fetch_req_addr;
  reg fetch1_req_valid;
  reg [CW_TCM_WORD_ADDR_W-1:0] fetch1_req_addr;
  reg data_req_valid;
  reg [CW_TCM_OFFSET_W-1:0] data_req_addr;
  reg [CW_SIZE_W-1:0] data_req_size;
  reg data_req_write;
  reg [CW_AMO_OP_W-1:0] data_req_amo;
  reg [CW_TCM_DATA_W-1:0] data_req_wdata;
  reg data1_req_valid;
  reg [CW_TCM_OFFSET_W-1:0] data1_req_addr;
  reg [CW_SIZE_W-1:0] data1_req_size;
  reg data1_req_write;
  reg [CW_AMO_OP_W-1:0] data1_req_amo;
  reg [CW_TCM_DATA_W-1:0] data1_req_wdata;
  reg undo_ready;
  reg unwind_valid;
  reg [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  reg [CW_TCM_DATA_W-1:0] unwind_data;
  reg win_req_valid;
  reg win_req_write;
  reg [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  reg [CW_TCM_WIN_DATA_W-1:0] win_req_wdata;
  reg [CW_TCM_WIN_STRB_W-1:0] win_req_strb;
  reg [CW_TCM_INJECT_W-1:0] win_req_inject;
  reg scrub_en;
  reg [CW_TCM_SCRUB_CNT_W-1:0] scrub_interval;

  // outputs
  wire init_done;
  wire fetch_req_ready;
  wire fetch_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] fetch_rsp_data;
  wire fetch_rsp_err;
  wire fetch1_req_ready;
  wire fetch1_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] fetch1_rsp_data;
  wire fetch1_rsp_err;
  wire data_req_ready;
  wire data_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] data_rsp_rdata;
  wire data_rsp_err;
  wire data1_req_ready;
  wire data1_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] data1_rsp_rdata;
  wire data1_rsp_err;
  wire undo_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr;
  wire [CW_TCM_DATA_W-1:0] undo_data;
  wire unwind_ready;
  wire win_req_ready;
  wire win_rsp_valid;
  wire [CW_TCM_WIN_DATA_W-1:0] win_rsp_rdata;
  wire win_rsp_err;
  wire [CW_TCM_SRCS-1:0] err_corr;
  wire [CW_TCM_SRCS-1:0] err_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] err_addr;

  cw_tcm u_dut (
      .clk(clk),
      .por_rst_n(por_rst_n),
      .rst_n(rst_n),
      .cfg_split(cfg_split),
      .quiesce(quiesce),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_addr(fetch_req_addr),
      .fetch1_req_valid(fetch1_req_valid),
      .fetch1_req_addr(fetch1_req_addr),
      .data_req_valid(data_req_valid),
      .data_req_addr(data_req_addr),
      .data_req_size(data_req_size),
      .data_req_write(data_req_write),
      .data_req_amo(data_req_amo),
      .data_req_wdata(data_req_wdata),
      .data1_req_valid(data1_req_valid),
      .data1_req_addr(data1_req_addr),
      .data1_req_size(data1_req_size),
      .data1_req_write(data1_req_write),
      .data1_req_amo(data1_req_amo),
      .data1_req_wdata(data1_req_wdata),
      .undo_ready(undo_ready),
      .unwind_valid(unwind_valid),
      .unwind_addr(unwind_addr),
      .unwind_data(unwind_data),
      .win_req_valid(win_req_valid),
      .win_req_write(win_req_write),
      .win_req_addr(win_req_addr),
      .win_req_wdata(win_req_wdata),
      .win_req_strb(win_req_strb),
      .win_req_inject(win_req_inject),
      .scrub_en(scrub_en),
      .scrub_interval(scrub_interval),
      .init_done(init_done),
      .fetch_req_ready(fetch_req_ready),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_data(fetch_rsp_data),
      .fetch_rsp_err(fetch_rsp_err),
      .fetch1_req_ready(fetch1_req_ready),
      .fetch1_rsp_valid(fetch1_rsp_valid),
      .fetch1_rsp_data(fetch1_rsp_data),
      .fetch1_rsp_err(fetch1_rsp_err),
      .data_req_ready(data_req_ready),
      .data_rsp_valid(data_rsp_valid),
      .data_rsp_rdata(data_rsp_rdata),
      .data_rsp_err(data_rsp_err),
      .data1_req_ready(data1_req_ready),
      .data1_rsp_valid(data1_rsp_valid),
      .data1_rsp_rdata(data1_rsp_rdata),
      .data1_rsp_err(data1_rsp_err),
      .undo_valid(undo_valid),
      .undo_addr(undo_addr),
      .undo_data(undo_data),
      .unwind_ready(unwind_ready),
      .win_req_ready(win_req_ready),
      .win_rsp_valid(win_rsp_valid),
      .win_rsp_rdata(win_rsp_rdata),
      .win_rsp_err(win_rsp_err),
      .err_corr(err_corr),
      .err_uncorr(err_uncorr),
      .err_addr(err_addr)
  );

  // handshakes and error flags
  wire [CW_TCM_SRCS+CW_TCM_SRCS+18-1:0] control = {
    init_done,
    fetch_req_ready,
    fetch_rsp_valid,
    fetch_rsp_err,
    fetch1_req_ready,
    fetch1_rsp_valid,
    fetch1_rsp_err,
    data_req_ready,
    data_rsp_valid,
    data_rsp_err,
    data1_req_ready,
    data1_rsp_valid,
    data1_rsp_err,
    undo_valid,
    unwind_ready,
    win_req_ready,
    win_rsp_valid,
    win_rsp_err,
    err_corr,
    err_uncorr
  };

  // ram data, checked only while its valid is high
  wire [CW_TCM_DATA_W-1:0] fetch_data = fetch_rsp_data;
  wire [CW_TCM_DATA_W-1:0] fetch1_data = fetch1_rsp_data;
  wire [CW_TCM_DATA_W-1:0] load_data = data_rsp_rdata;
  wire [CW_TCM_DATA_W-1:0] load1_data = data1_rsp_rdata;
  wire [CW_TCM_WORD_ADDR_W+CW_TCM_DATA_W-1:0] undo_entry = {undo_addr, undo_data};
  wire [CW_TCM_WIN_DATA_W-1:0] window_data = win_rsp_rdata;
  wire [CW_TCM_WORD_ADDR_W-1:0] error_address = err_addr;

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      cfg_split = value;
      quiesce = value;
      fetch_req_valid = value;
      fetch_req_addr = {CW_TCM_WORD_ADDR_W{value}};
      fetch1_req_valid = value;
      fetch1_req_addr = {CW_TCM_WORD_ADDR_W{value}};
      data_req_valid = value;
      data_req_addr = {CW_TCM_OFFSET_W{value}};
      data_req_size = {CW_SIZE_W{value}};
      data_req_write = value;
      data_req_amo = {CW_AMO_OP_W{value}};
      data_req_wdata = {CW_TCM_DATA_W{value}};
      data1_req_valid = value;
      data1_req_addr = {CW_TCM_OFFSET_W{value}};
      data1_req_size = {CW_SIZE_W{value}};
      data1_req_write = value;
      data1_req_amo = {CW_AMO_OP_W{value}};
      data1_req_wdata = {CW_TCM_DATA_W{value}};
      undo_ready = value;
      unwind_valid = value;
      unwind_addr = {CW_TCM_WORD_ADDR_W{value}};
      unwind_data = {CW_TCM_DATA_W{value}};
      win_req_valid = value;
      win_req_write = value;
      win_req_addr = {CW_TCM_WIN_ADDR_W{value}};
      win_req_wdata = {CW_TCM_WIN_DATA_W{value}};
      win_req_strb = {CW_TCM_WIN_STRB_W{value}};
      win_req_inject = {CW_TCM_INJECT_W{value}};
      scrub_en = value;
      scrub_interval = {CW_TCM_SCRUB_CNT_W{value}};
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
      if (fetch_rsp_valid === 1'b1 && ^fetch_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d fetch data unknown: %b", phase, cycle, fetch_data);
        errors = errors + 1;
      end
      if (fetch1_rsp_valid === 1'b1 && ^fetch1_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d fetch1 data unknown: %b", phase, cycle, fetch1_data);
        errors = errors + 1;
      end
      if (data_rsp_valid === 1'b1 && ^load_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d load data unknown: %b", phase, cycle, load_data);
        errors = errors + 1;
      end
      if (data1_rsp_valid === 1'b1 && ^load1_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d load1 data unknown: %b", phase, cycle, load1_data);
        errors = errors + 1;
      end
      if (undo_valid === 1'b1 && ^undo_entry === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d undo entry unknown: %b", phase, cycle, undo_entry);
        errors = errors + 1;
      end
      if (win_rsp_valid === 1'b1 && ^window_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d window data unknown: %b", phase, cycle, window_data);
        errors = errors + 1;
      end
      if ((|{err_corr, err_uncorr}) === 1'b1 && ^error_address === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d error address unknown: %b", phase, cycle,
                 error_address);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop and ram word starts at x and every input is x until both resets
  // are asserted. The inputs take their idle values one cycle before the
  // release, and the run covers the initialization sweep and the first scrub
  // reads behind it.
  initial begin
    errors = 0;
    clk = 1'b0;
    por_rst_n = 1'bx;
    rst_n = 1'bx;
    set_inputs(1'bx);
    repeat (2) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-xstart: control outputs known before reset, the netlist did not start from x");
      errors = errors + 1;
    end

    por_rst_n = 1'b0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES - 1) begin
        set_inputs(1'b0);
        undo_ready = 1'b1;
        scrub_en = 1'b1;
        scrub_interval = 1;
      end
    end

    por_rst_n = 1'b1;
    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_tcm PASS, every control output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_tcm FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
