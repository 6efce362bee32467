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

module cw_axi_arb_chk (
    clk,
    rst_n,
    mst_quiesce,
    mst0_req_valid,
    mst0_req_ready,
    mst0_req_write,
    mst0_req_blocked,
    mst0_stale,
    mst0_rsp_valid,
    mst1_req_valid,
    mst1_req_ready,
    mst1_req_write,
    mst1_req_blocked,
    mst1_stale,
    mst1_rsp_valid,
    axi_awid,
    axi_awvalid,
    axi_wvalid,
    axi_bid,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_arvalid,
    axi_rid,
    axi_rvalid,
    axi_rready,
    slot_busy_q,
    slot_write_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mst_quiesce;
  input wire mst0_req_valid;
  input wire mst0_req_ready;
  input wire mst0_req_write;
  input wire mst0_req_blocked;
  input wire mst0_stale;
  input wire mst0_rsp_valid;
  input wire mst1_req_valid;
  input wire mst1_req_ready;
  input wire mst1_req_write;
  input wire mst1_req_blocked;
  input wire mst1_stale;
  input wire mst1_rsp_valid;
  input wire [CW_AXI_ID_W-1:0] axi_awid;
  input wire axi_awvalid;
  input wire axi_wvalid;
  input wire [CW_AXI_ID_W-1:0] axi_bid;
  input wire axi_bvalid;
  input wire axi_bready;
  input wire [CW_AXI_ID_W-1:0] axi_arid;
  input wire axi_arvalid;
  input wire [CW_AXI_ID_W-1:0] axi_rid;
  input wire axi_rvalid;
  input wire axi_rready;
  input wire [1:0] slot_busy_q;
  input wire [1:0] slot_write_q;

  // who wants a free address channel, seen from the ports
  wire chk_want0 = mst0_req_valid && !slot_busy_q[0] && !mst_quiesce &&
      (mst0_req_write ? (!axi_awvalid && !axi_wvalid) : !axi_arvalid);
  wire chk_want1 = mst1_req_valid && !slot_busy_q[1] && !mst_quiesce &&
      (mst1_req_write ? (!axi_awvalid && !axi_wvalid) : !axi_arvalid);
  wire chk_read_conflict = chk_want0 && chk_want1 && !mst0_req_write && !mst1_req_write;
  wire chk_write_conflict = chk_want0 && chk_want1 && mst0_req_write && mst1_req_write;
  wire chk_both_open = slot_busy_q[0] && slot_busy_q[1];

  // channel still held by the other port's timed-out transfer
  wire chk_read_held0 = axi_arvalid && (axi_arid == CW_AXI_ID_CORE0) && mst0_stale;
  wire chk_read_held1 = axi_arvalid && (axi_arid == CW_AXI_ID_CORE1) && mst1_stale;
  wire chk_write_held0 = (axi_awvalid || axi_wvalid) && (axi_awid == CW_AXI_ID_CORE0) && mst0_stale;
  wire chk_write_held1 = (axi_awvalid || axi_wvalid) && (axi_awid == CW_AXI_ID_CORE1) && mst1_stale;
  wire chk_stuck0 = mst0_req_valid && (mst0_req_write ? chk_write_held1 : chk_read_held1);
  wire chk_stuck1 = mst1_req_valid && (mst1_req_write ? chk_write_held0 : chk_read_held0);

  // winner of the last conflict on each channel, port 1 before the first so that port 0 wins it
  reg chk_read_last_q;
  reg chk_write_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_last_q  <= 1'b1;
      chk_write_last_q <= 1'b1;
    end else begin
      if (chk_read_conflict) begin
        chk_read_last_q <= mst1_req_ready;
      end
      if (chk_write_conflict) begin
        chk_write_last_q <= mst1_req_ready;
      end
    end
  end

  // verilog_format: off
  // a wanted free channel is always granted, to exactly one port, alternating under conflict
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_read_conflict || chk_write_conflict) |-> (mst0_req_ready != mst1_req_ready));

  a_grant_free0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_want0 && !chk_read_conflict && !chk_write_conflict) |-> mst0_req_ready);

  a_grant_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_want1 && !chk_read_conflict && !chk_write_conflict) |-> mst1_req_ready);

  a_read_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_read_conflict |-> (mst1_req_ready != chk_read_last_q));

  a_write_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_write_conflict |-> (mst1_req_ready != chk_write_last_q));

  // one transaction per core, grants only to wanting ports
  a_ready_wanted0 :
  assert property (@(posedge clk) disable iff (!rst_n) mst0_req_ready |-> chk_want0);

  a_ready_wanted1 :
  assert property (@(posedge clk) disable iff (!rst_n) mst1_req_ready |-> chk_want1);

  // refusal behind a timed-out transfer, never beside a grant
  a_blocked0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst0_req_blocked == chk_stuck0) && !(mst0_req_blocked && mst0_req_ready));

  a_blocked1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst1_req_blocked == chk_stuck1) && !(mst1_req_blocked && mst1_req_ready));

  // ids of the issued transactions
  a_arid0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst0_req_ready && !mst0_req_write) |=> (axi_arvalid && axi_arid == CW_AXI_ID_CORE0));

  a_arid1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst1_req_ready && !mst1_req_write) |=> (axi_arvalid && axi_arid == CW_AXI_ID_CORE1));

  a_awid0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst0_req_ready && mst0_req_write) |=> (axi_awvalid && axi_awid == CW_AXI_ID_CORE0));

  a_awid1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mst1_req_ready && mst1_req_write) |=> (axi_awvalid && axi_awid == CW_AXI_ID_CORE1));

  // with both cores waiting on one channel the response goes by id
  a_b_by_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_bvalid && axi_bready && chk_both_open && (&slot_write_q) && axi_bid == CW_AXI_ID_CORE1)
      |=> (mst1_rsp_valid && !mst0_rsp_valid));

  a_r_by_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_rvalid && axi_rready && chk_both_open && !(|slot_write_q) && axi_rid == CW_AXI_ID_CORE0)
      |=> (mst0_rsp_valid && !mst1_rsp_valid));
  // verilog_format: on

endmodule

bind cw_axi_master cw_axi_arb_chk u_axi_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mst_quiesce(mst_quiesce),
    .mst0_req_valid(mst0_req_valid),
    .mst0_req_ready(mst0_req_ready),
    .mst0_req_write(mst0_req_write),
    .mst0_req_blocked(mst0_req_blocked),
    .mst0_stale(mst0_stale),
    .mst0_rsp_valid(mst0_rsp_valid),
    .mst1_req_valid(mst1_req_valid && (CW_HAS_SPLIT != 0)),
    .mst1_req_ready(mst1_req_ready),
    .mst1_req_write(mst1_req_write),
    .mst1_req_blocked(mst1_req_blocked),
    .mst1_stale(mst1_stale),
    .mst1_rsp_valid(mst1_rsp_valid),
    .axi_awid(axi_awid),
    .axi_awvalid(axi_awvalid),
    .axi_wvalid(axi_wvalid),
    .axi_bid(axi_bid),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .axi_arid(axi_arid),
    .axi_arvalid(axi_arvalid),
    .axi_rid(axi_rid),
    .axi_rvalid(axi_rvalid),
    .axi_rready(axi_rready),
    .slot_busy_q(slot_busy_q),
    .slot_write_q(slot_write_q)
);
