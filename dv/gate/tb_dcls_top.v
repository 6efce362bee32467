`timescale 1ns / 1ps

module tb_dcls_top;

  `include "cw_params.vh"

  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  reg clk;
  reg por_n;
  reg rst_n;

  // inputs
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
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [CW_APB_ADDR_W-1:0] apb_paddr;
  reg [CW_APB_DATA_W-1:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  reg [1:0] irq_ext;
  reg [1:0] irq_timer;
  reg [1:0] irq_soft;
  reg [1:0] debug_req;
  reg [CW_XLEN-1:0] mtime;

  // outputs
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
  wire apb_pready;
  wire [CW_APB_DATA_W-1:0] apb_prdata;
  wire apb_pslverr;
  wire fault_irq;
  wire err_pin;
  wire safe_state;

  cw_dcls_top u_dut (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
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
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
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
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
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
      .irq_ext(irq_ext),
      .irq_timer(irq_timer),
      .irq_soft(irq_soft),
      .debug_req(debug_req),
      .mtime(mtime),
      .fault_irq(fault_irq),
      .err_pin(err_pin),
      .safe_state(safe_state)
  );

  // control outputs
  wire [9:0] control = {
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    apb_pslverr,
    fault_irq,
    err_pin,
    safe_state
  };

  // address, data and constant fields, all with reset values
  wire [2*CW_AXI_ID_W+2*CW_ADDR_W+CW_AXI_DATA_W+CW_STRB_W+CW_APB_DATA_W+2*25:0] fields = {
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awqos,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    apb_prdata
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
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
      apb_psel = value;
      apb_penable = value;
      apb_pwrite = value;
      apb_paddr = {CW_APB_ADDR_W{value}};
      apb_pwdata = {CW_APB_DATA_W{value}};
      apb_pstrb = {4{value}};
      apb_pprot = {3{value}};
      irq_ext = {2{value}};
      irq_timer = {2{value}};
      irq_soft = {2{value}};
      debug_req = {2{value}};
      mtime = {CW_XLEN{value}};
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
      if (^fields === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d field outputs unknown: %b", phase, cycle, fields);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop and ram word starts at x and every input is x until reset is
  // asserted. The inputs take their idle values one cycle before the release.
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
      check("in reset");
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
      $display(
          "gate-xstart: cw_dcls_top PASS, every output known in reset and for %0d cycles after",
          RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_dcls_top FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
