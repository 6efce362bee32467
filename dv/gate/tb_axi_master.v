`timescale 1ns / 1ps

module tb_axi_master;

  `include "cw_params.vh"

  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg rst_n;

  // inputs
  reg mst_quiesce;
  reg mst0_req_valid;
  reg [CW_ADDR_W-1:0] mst0_req_addr;
  reg [CW_SIZE_W-1:0] mst0_req_size;
  reg mst0_req_write;
  reg [CW_XLEN-1:0] mst0_req_wdata;
  reg mst0_req_priv;
  reg mst1_req_valid;
  reg [CW_ADDR_W-1:0] mst1_req_addr;
  reg [CW_SIZE_W-1:0] mst1_req_size;
  reg mst1_req_write;
  reg [CW_XLEN-1:0] mst1_req_wdata;
  reg mst1_req_priv;
  reg mst0_stale;
  reg mst1_stale;
  reg axi_awready;
  reg axi_wready;
  reg [CW_AXI_ID_W-1:0] axi_bid;
  reg [1:0] axi_bresp;
  reg axi_bvalid;
  reg axi_arready;
  reg [CW_AXI_ID_W-1:0] axi_rid;
  reg [CW_AXI_DATA_W-1:0] axi_rdata;
  reg [1:0] axi_rresp;
  reg axi_rlast;
  reg axi_rvalid;

  // outputs
  wire mst0_req_ready;
  wire mst0_req_blocked;
  wire mst1_req_blocked;
  wire mst0_rsp_valid;
  wire [CW_XLEN-1:0] mst0_rsp_rdata;
  wire mst0_rsp_err;
  wire mst1_req_ready;
  wire mst1_rsp_valid;
  wire [CW_XLEN-1:0] mst1_rsp_rdata;
  wire mst1_rsp_err;
  wire mst_fault_err;
  wire [CW_ADDR_W-1:0] mst_fault_addr;
  wire [CW_AXI_ID_W-1:0] axi_awid;
  wire [CW_ADDR_W-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awlock;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire [3:0] axi_awqos;
  wire axi_awvalid;
  wire [CW_AXI_DATA_W-1:0] axi_wdata;
  wire [CW_STRB_W-1:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;
  wire [CW_AXI_ID_W-1:0] axi_arid;
  wire [CW_ADDR_W-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arlock;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire [3:0] axi_arqos;
  wire axi_arvalid;
  wire axi_rready;

  cw_axi_master u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .mst_quiesce(mst_quiesce),
      .mst0_req_valid(mst0_req_valid),
      .mst0_req_addr(mst0_req_addr),
      .mst0_req_size(mst0_req_size),
      .mst0_req_write(mst0_req_write),
      .mst0_req_wdata(mst0_req_wdata),
      .mst0_req_priv(mst0_req_priv),
      .mst0_stale(mst0_stale),
      .mst1_req_valid(mst1_req_valid),
      .mst1_req_addr(mst1_req_addr),
      .mst1_req_size(mst1_req_size),
      .mst1_req_write(mst1_req_write),
      .mst1_req_wdata(mst1_req_wdata),
      .mst1_req_priv(mst1_req_priv),
      .mst1_stale(mst1_stale),
      .axi_awready(axi_awready),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .mst0_req_ready(mst0_req_ready),
      .mst0_req_blocked(mst0_req_blocked),
      .mst0_rsp_valid(mst0_rsp_valid),
      .mst0_rsp_rdata(mst0_rsp_rdata),
      .mst0_rsp_err(mst0_rsp_err),
      .mst1_req_ready(mst1_req_ready),
      .mst1_req_blocked(mst1_req_blocked),
      .mst1_rsp_valid(mst1_rsp_valid),
      .mst1_rsp_rdata(mst1_rsp_rdata),
      .mst1_rsp_err(mst1_rsp_err),
      .mst_fault_err(mst_fault_err),
      .mst_fault_addr(mst_fault_addr),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awqos(axi_awqos),
      .axi_awvalid(axi_awvalid),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arqos(axi_arqos),
      .axi_arvalid(axi_arvalid),
      .axi_rready(axi_rready)
  );

  // handshakes, response flags and the constant burst fields
  wire [8+2+4+4+8+2+4+4+17-1:0] control = {
    mst0_req_ready,
    mst0_req_blocked,
    mst0_rsp_valid,
    mst0_rsp_err,
    mst1_req_ready,
    mst1_req_blocked,
    mst1_rsp_valid,
    mst1_rsp_err,
    mst_fault_err,
    axi_awlen,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awqos,
    axi_awvalid,
    axi_wlast,
    axi_wvalid,
    axi_bready,
    axi_arlen,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arqos,
    axi_arvalid,
    axi_rready
  };

  // payload fields, checked only while their valid is high
  wire [CW_XLEN-1:0] response0 = mst0_rsp_rdata;
  wire [CW_XLEN-1:0] response1 = mst1_rsp_rdata;
  wire [CW_ADDR_W-1:0] fault = mst_fault_addr;
  wire [CW_AXI_ID_W+CW_ADDR_W+3+3-1:0] write_address = {
    axi_awid, axi_awaddr, axi_awsize, axi_awprot
  };
  wire [CW_AXI_DATA_W+CW_STRB_W-1:0] write_data = {axi_wdata, axi_wstrb};
  wire [CW_AXI_ID_W+CW_ADDR_W+3+3-1:0] read_address = {
    axi_arid, axi_araddr, axi_arsize, axi_arprot
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      mst_quiesce = value;
      mst0_req_valid = value;
      mst0_req_addr = {CW_ADDR_W{value}};
      mst0_req_size = {CW_SIZE_W{value}};
      mst0_req_write = value;
      mst0_req_wdata = {CW_XLEN{value}};
      mst0_req_priv = value;
      mst1_req_valid = value;
      mst1_req_addr = {CW_ADDR_W{value}};
      mst1_req_size = {CW_SIZE_W{value}};
      mst1_req_write = value;
      mst1_req_wdata = {CW_XLEN{value}};
      mst1_req_priv = value;
      mst0_stale = value;
      mst1_stale = value;
      axi_awready = value;
      axi_wready = value;
      axi_bid = {CW_AXI_ID_W{value}};
      axi_bresp = {2{value}};
      axi_bvalid = value;
      axi_arready = value;
      axi_rid = {CW_AXI_ID_W{value}};
      axi_rdata = {CW_AXI_DATA_W{value}};
      axi_rresp = {2{value}};
      axi_rlast = value;
      axi_rvalid = value;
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
      if (mst0_rsp_valid === 1'b1 && ^response0 === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d response0 unknown: %b", phase, cycle, response0);
        errors = errors + 1;
      end
      if (mst1_rsp_valid === 1'b1 && ^response1 === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d response1 unknown: %b", phase, cycle, response1);
        errors = errors + 1;
      end
      if (mst_fault_err === 1'b1 && ^fault === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d fault unknown: %b", phase, cycle, fault);
        errors = errors + 1;
      end
      if (axi_awvalid === 1'b1 && ^write_address === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d write address unknown: %b", phase, cycle,
                 write_address);
        errors = errors + 1;
      end
      if (axi_wvalid === 1'b1 && ^write_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d write data unknown: %b", phase, cycle, write_data);
        errors = errors + 1;
      end
      if (axi_arvalid === 1'b1 && ^read_address === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d read address unknown: %b", phase, cycle, read_address);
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
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display(
          "gate-xstart: cw_axi_master PASS, every control output known for %0d cycles after reset",
          RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_axi_master FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
