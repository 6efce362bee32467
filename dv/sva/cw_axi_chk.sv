module cw_axi_chk (
    clk,
    rst_n,
    mst_quiesce,
    axi_awaddr,
    axi_awsize,
    axi_awprot,
    axi_awid,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wvalid,
    axi_wready,
    axi_bready,
    axi_araddr,
    axi_arsize,
    axi_arprot,
    axi_arid,
    axi_arvalid,
    axi_arready,
    axi_rready,
    slot_busy_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mst_quiesce;
  input wire [CW_ADDR_W-1:0] axi_awaddr;
  input wire [2:0] axi_awsize;
  input wire [2:0] axi_awprot;
  input wire [CW_AXI_ID_W-1:0] axi_awid;
  input wire axi_awvalid;
  input wire axi_awready;
  input wire [CW_AXI_DATA_W-1:0] axi_wdata;
  input wire [CW_STRB_W-1:0] axi_wstrb;
  input wire axi_wvalid;
  input wire axi_wready;
  input wire axi_bready;
  input wire [CW_ADDR_W-1:0] axi_araddr;
  input wire [2:0] axi_arsize;
  input wire [2:0] axi_arprot;
  input wire [CW_AXI_ID_W-1:0] axi_arid;
  input wire axi_arvalid;
  input wire axi_arready;
  input wire axi_rready;
  input wire [1:0] slot_busy_q;

  wire [CW_ADDR_W+CW_AXI_ID_W+5:0] chk_aw_payload = {axi_awaddr, axi_awsize, axi_awprot, axi_awid};
  wire [CW_AXI_DATA_W+CW_STRB_W-1:0] chk_w_payload = {axi_wdata, axi_wstrb};
  wire [CW_ADDR_W+CW_AXI_ID_W+5:0] chk_ar_payload = {axi_araddr, axi_arsize, axi_arprot, axi_arid};

  // verilog_format: off
  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> (!axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_bready && !axi_rready));

  // valid held and payload stable until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_awvalid && !axi_awready) |=> (axi_awvalid && $stable(chk_aw_payload)));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_wvalid && !axi_wready) |=> (axi_wvalid && $stable(chk_w_payload)));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_arvalid && !axi_arready) |=> (axi_arvalid && $stable(chk_ar_payload)));

  // aw and w start together
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_awvalid) |-> $rose(axi_wvalid));

  // no transaction starts under quiesce
  a_quiesce_aw :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_awvalid) |-> $past(!mst_quiesce));

  a_quiesce_ar :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_arvalid) |-> $past(!mst_quiesce));

  // response ready only while a transaction waits
  a_bready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bready |-> (|slot_busy_q));

  a_rready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rready |-> (|slot_busy_q));

  // single beats, naturally aligned
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> ((axi_awaddr & ((32'd1 << axi_awsize) - 32'd1)) == 32'd0));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> ((axi_araddr & ((32'd1 << axi_arsize) - 32'd1)) == 32'd0));
  // verilog_format: on

endmodule
