module cw_axi_master (
    clk,
    rst_n,
    mst_quiesce,
    mst0_req_valid,
    mst0_req_ready,
    mst0_req_addr,
    mst0_req_size,
    mst0_req_write,
    mst0_req_wdata,
    mst0_req_priv,
    mst0_req_blocked,
    mst0_stale,
    mst0_rsp_valid,
    mst0_rsp_rdata,
    mst0_rsp_err,
    mst1_req_valid,
    mst1_req_ready,
    mst1_req_addr,
    mst1_req_size,
    mst1_req_write,
    mst1_req_wdata,
    mst1_req_priv,
    mst1_req_blocked,
    mst1_stale,
    mst1_rsp_valid,
    mst1_rsp_rdata,
    mst1_rsp_err,
    mst_fault_err,
    mst_fault_addr,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awqos,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready
);

  `include "cw_params.vh"

  localparam PORTS = 2;
  localparam [CW_AXI_BURST_W-1:0] BURST_INCR = 2'b01;

  input wire clk;
  input wire rst_n;
  input wire mst_quiesce;

  // port 0, main core gate
  input wire mst0_req_valid;
  output wire mst0_req_ready;
  input wire [CW_ADDR_W-1:0] mst0_req_addr;
  input wire [CW_SIZE_W-1:0] mst0_req_size;
  input wire mst0_req_write;
  input wire [CW_XLEN-1:0] mst0_req_wdata;
  input wire mst0_req_priv;
  output wire mst0_req_blocked;
  input wire mst0_stale;
  output reg mst0_rsp_valid;
  output reg [CW_XLEN-1:0] mst0_rsp_rdata;
  output reg mst0_rsp_err;

  // port 1, second core gate in split mode
  input wire mst1_req_valid;
  output wire mst1_req_ready;
  input wire [CW_ADDR_W-1:0] mst1_req_addr;
  input wire [CW_SIZE_W-1:0] mst1_req_size;
  input wire mst1_req_write;
  input wire [CW_XLEN-1:0] mst1_req_wdata;
  input wire mst1_req_priv;
  output wire mst1_req_blocked;
  input wire mst1_stale;
  output reg mst1_rsp_valid;
  output reg [CW_XLEN-1:0] mst1_rsp_rdata;
  output reg mst1_rsp_err;

  // error response report
  output reg mst_fault_err;
  output reg [CW_ADDR_W-1:0] mst_fault_addr;

  // write address
  output reg [CW_AXI_ID_W-1:0] axi_awid;
  output reg [CW_ADDR_W-1:0] axi_awaddr;
  output wire [CW_AXI_LEN_W-1:0] axi_awlen;
  output reg [CW_AXI_SIZE_W-1:0] axi_awsize;
  output wire [CW_AXI_BURST_W-1:0] axi_awburst;
  output wire axi_awlock;
  output wire [CW_AXI_CACHE_W-1:0] axi_awcache;
  output reg [CW_AXI_PROT_W-1:0] axi_awprot;
  output wire [CW_AXI_QOS_W-1:0] axi_awqos;
  output reg axi_awvalid;
  input wire axi_awready;

  // write data
  output reg [CW_AXI_DATA_W-1:0] axi_wdata;
  output reg [CW_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  output reg axi_wvalid;
  input wire axi_wready;

  // write response
  input wire [CW_AXI_ID_W-1:0] axi_bid;
  /* verilator lint_off UNUSEDSIGNAL */
  // bit 0 only separates okay from exokay and slverr from decerr, which are treated alike
  input wire [CW_AXI_RESP_W-1:0] axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire axi_bvalid;
  output wire axi_bready;

  // read address
  output reg [CW_AXI_ID_W-1:0] axi_arid;
  output reg [CW_ADDR_W-1:0] axi_araddr;
  output wire [CW_AXI_LEN_W-1:0] axi_arlen;
  output reg [CW_AXI_SIZE_W-1:0] axi_arsize;
  output wire [CW_AXI_BURST_W-1:0] axi_arburst;
  output wire axi_arlock;
  output wire [CW_AXI_CACHE_W-1:0] axi_arcache;
  output reg [CW_AXI_PROT_W-1:0] axi_arprot;
  output wire [CW_AXI_QOS_W-1:0] axi_arqos;
  output reg axi_arvalid;
  input wire axi_arready;

  // read data
  input wire [CW_AXI_ID_W-1:0] axi_rid;
  input wire [CW_AXI_DATA_W-1:0] axi_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // every transaction is a single beat, so rlast adds nothing, and rresp bit 0 is ignored as for b
  input wire [CW_AXI_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire axi_rvalid;
  output wire axi_rready;

  reg [PORTS-1:0] slot_busy_q;
  reg [PORTS-1:0] slot_write_q;
  reg [CW_ADDR_W-1:0] slot_addr_q[0:PORTS-1];
  reg arb_read_prio_q;
  reg arb_write_prio_q;

  wire [PORTS-1:0] port_valid;
  wire [PORTS-1:0] port_write;
  wire [PORTS-1:0] port_eligible;
  wire [PORTS-1:0] port_grant;
  wire read_conflict;
  wire write_conflict;
  wire read_free;
  wire write_free;
  wire [PORTS-1:0] port_stale;
  wire read_owner;
  wire write_owner;
  wire read_stuck;
  wire write_stuck;

  wire [CW_ADDR_W-1:0] rd_addr;
  wire [CW_SIZE_W-1:0] rd_size;
  wire rd_priv;
  wire rd_port;
  wire [CW_ADDR_W-1:0] wr_addr;
  wire [CW_SIZE_W-1:0] wr_size;
  wire [CW_XLEN-1:0] wr_wdata;
  wire wr_priv;
  wire wr_port;
  wire [CW_STRB_W-1:0] wr_mask;
  wire [CW_AXI_DATA_W-1:0] wr_lanes;

  wire [PORTS-1:0] b_open;
  wire [PORTS-1:0] r_open;
  wire b_fire;
  wire r_fire;
  wire b_port;
  wire r_port;
  wire b_error;
  wire r_error;

  // constant fields
  assign axi_awlen = {CW_AXI_LEN_W{1'b0}};
  assign axi_awburst = BURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = {CW_AXI_CACHE_W{1'b0}};
  assign axi_awqos = {CW_AXI_QOS_W{1'b0}};
  assign axi_wlast = 1'b1;
  assign axi_arlen = {CW_AXI_LEN_W{1'b0}};
  assign axi_arburst = BURST_INCR;
  assign axi_arlock = 1'b0;
  assign axi_arcache = {CW_AXI_CACHE_W{1'b0}};
  assign axi_arqos = {CW_AXI_QOS_W{1'b0}};

  // round robin per address channel, flipped after every cycle in which both gates want the
  // channel, with port 0 winning the first such cycle after reset
  assign port_valid = (CW_HAS_SPLIT != 0) ? {mst1_req_valid, mst0_req_valid} :
      {1'b0, mst0_req_valid};
  assign port_write = {mst1_req_write, mst0_req_write};
  assign read_free = !axi_arvalid;
  assign write_free = !axi_awvalid && !axi_wvalid;
  assign port_eligible[0] = port_valid[0] && !slot_busy_q[0] && !mst_quiesce &&
      (port_write[0] ? write_free : read_free);
  assign port_eligible[1] = port_valid[1] && !slot_busy_q[1] && !mst_quiesce &&
      (port_write[1] ? write_free : read_free);
  assign read_conflict = (&port_eligible) && !port_write[0] && !port_write[1];
  assign write_conflict = (&port_eligible) && port_write[0] && port_write[1];
  assign port_grant[0] = port_eligible[0] && !(read_conflict && arb_read_prio_q) &&
      !(write_conflict && arb_write_prio_q);
  assign port_grant[1] = port_eligible[1] && !(read_conflict && !arb_read_prio_q) &&
      !(write_conflict && !arb_write_prio_q);

  assign mst0_req_ready = port_grant[0];
  assign mst1_req_ready = port_grant[1];

  // channel held by a timed-out transfer
  assign port_stale = {mst1_stale, mst0_stale};
  assign read_owner = (axi_arid == CW_AXI_ID_CORE1);
  assign write_owner = (axi_awid == CW_AXI_ID_CORE1);
  assign read_stuck = axi_arvalid && port_stale[read_owner];
  assign write_stuck = !write_free && port_stale[write_owner];
  assign mst0_req_blocked = port_valid[0] &&
      (port_write[0] ? (write_stuck && write_owner) : (read_stuck && read_owner));
  assign mst1_req_blocked = port_valid[1] &&
      (port_write[1] ? (write_stuck && !write_owner) : (read_stuck && !read_owner));

  // channel payloads, at most one grant per channel
  assign rd_port = port_grant[1] && !port_write[1];
  assign rd_addr = rd_port ? mst1_req_addr : mst0_req_addr;
  assign rd_size = rd_port ? mst1_req_size : mst0_req_size;
  assign rd_priv = rd_port ? mst1_req_priv : mst0_req_priv;
  assign wr_port = port_grant[1] && port_write[1];
  assign wr_addr = wr_port ? mst1_req_addr : mst0_req_addr;
  assign wr_size = wr_port ? mst1_req_size : mst0_req_size;
  assign wr_wdata = wr_port ? mst1_req_wdata : mst0_req_wdata;
  assign wr_priv = wr_port ? mst1_req_priv : mst0_req_priv;

  // byte lanes from right-aligned data
  assign wr_mask = (wr_size == CW_SIZE_B) ? 8'h01 : (wr_size == CW_SIZE_H) ? 8'h03 :
      (wr_size == CW_SIZE_W32) ? 8'h0f : 8'hff;
  assign wr_lanes = wr_wdata << {wr_addr[2:0], 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_read_prio_q  <= 1'b0;
      arb_write_prio_q <= 1'b0;
    end else begin
      if (read_conflict) begin
        arb_read_prio_q <= !arb_read_prio_q;
      end
      if (write_conflict) begin
        arb_write_prio_q <= !arb_write_prio_q;
      end
    end
  end

  // read address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid <= 1'b0;
      axi_arid <= CW_AXI_ID_CORE0;
      axi_araddr <= {CW_ADDR_W{1'b0}};
      axi_arsize <= {CW_AXI_SIZE_W{1'b0}};
      axi_arprot <= {CW_AXI_PROT_W{1'b0}};
    end else begin
      if (axi_arvalid && axi_arready) begin
        axi_arvalid <= 1'b0;
      end
      if ((port_grant[0] && !port_write[0]) || (port_grant[1] && !port_write[1])) begin
        axi_arvalid <= 1'b1;
        axi_arid <= rd_port ? CW_AXI_ID_CORE1 : CW_AXI_ID_CORE0;
        axi_araddr <= rd_addr;
        axi_arsize <= {1'b0, rd_size};
        axi_arprot <= {1'b0, 1'b0, rd_priv};
      end
    end
  end

  // write address and data channels, issued together
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awvalid <= 1'b0;
      axi_awid <= CW_AXI_ID_CORE0;
      axi_awaddr <= {CW_ADDR_W{1'b0}};
      axi_awsize <= {CW_AXI_SIZE_W{1'b0}};
      axi_awprot <= {CW_AXI_PROT_W{1'b0}};
      axi_wvalid <= 1'b0;
      axi_wdata <= {CW_AXI_DATA_W{1'b0}};
      axi_wstrb <= {CW_STRB_W{1'b0}};
    end else begin
      if (axi_awvalid && axi_awready) begin
        axi_awvalid <= 1'b0;
      end
      if (axi_wvalid && axi_wready) begin
        axi_wvalid <= 1'b0;
      end
      if ((port_grant[0] && port_write[0]) || (port_grant[1] && port_write[1])) begin
        axi_awvalid <= 1'b1;
        axi_awid <= wr_port ? CW_AXI_ID_CORE1 : CW_AXI_ID_CORE0;
        axi_awaddr <= wr_addr;
        axi_awsize <= {1'b0, wr_size};
        axi_awprot <= {1'b0, 1'b0, wr_priv};
        axi_wvalid <= 1'b1;
        axi_wdata <= wr_lanes;
        axi_wstrb <= wr_mask << wr_addr[2:0];
      end
    end
  end

  // responses
  assign b_open = slot_busy_q & slot_write_q;
  assign r_open = slot_busy_q & ~slot_write_q;
  assign axi_bready = |b_open;
  assign axi_rready = |r_open;
  assign b_fire = axi_bvalid && axi_bready;
  assign r_fire = axi_rvalid && axi_rready;
  assign b_error = axi_bresp[CW_AXI_RESP_ERR_BIT];
  assign r_error = axi_rresp[CW_AXI_RESP_ERR_BIT];

  // the id decides only while both cores wait on one channel, which needs split mode, so
  // lockstep responses reach port 0 whatever id the interconnect returns
  assign b_port = (&b_open) ? (axi_bid == CW_AXI_ID_CORE1) : b_open[1];
  assign r_port = (&r_open) ? (axi_rid == CW_AXI_ID_CORE1) : r_open[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= {PORTS{1'b0}};
      slot_write_q <= {PORTS{1'b0}};
      slot_addr_q[0] <= {CW_ADDR_W{1'b0}};
      slot_addr_q[1] <= {CW_ADDR_W{1'b0}};
      mst0_rsp_valid <= 1'b0;
      mst0_rsp_rdata <= {CW_XLEN{1'b0}};
      mst0_rsp_err <= 1'b0;
      mst1_rsp_valid <= 1'b0;
      mst1_rsp_rdata <= {CW_XLEN{1'b0}};
      mst1_rsp_err <= 1'b0;
      mst_fault_err <= 1'b0;
      mst_fault_addr <= {CW_ADDR_W{1'b0}};
    end else begin
      mst0_rsp_valid <= 1'b0;
      mst0_rsp_rdata <= {CW_XLEN{1'b0}};
      mst0_rsp_err   <= 1'b0;
      mst1_rsp_valid <= 1'b0;
      mst1_rsp_rdata <= {CW_XLEN{1'b0}};
      mst1_rsp_err   <= 1'b0;
      mst_fault_err  <= 1'b0;

      // accept
      if (port_grant[0]) begin
        slot_busy_q[0]  <= 1'b1;
        slot_write_q[0] <= port_write[0];
        slot_addr_q[0]  <= mst0_req_addr;
      end
      if (port_grant[1]) begin
        slot_busy_q[1]  <= 1'b1;
        slot_write_q[1] <= port_write[1];
        slot_addr_q[1]  <= mst1_req_addr;
      end

      // complete
      if (b_fire && !b_port && slot_busy_q[0] && slot_write_q[0]) begin
        slot_busy_q[0] <= 1'b0;
        mst0_rsp_valid <= 1'b1;
        mst0_rsp_err   <= b_error;
      end
      if (r_fire && !r_port && slot_busy_q[0] && !slot_write_q[0]) begin
        slot_busy_q[0] <= 1'b0;
        mst0_rsp_valid <= 1'b1;
        mst0_rsp_rdata <= axi_rdata;
        mst0_rsp_err   <= r_error;
      end
      if (b_fire && b_port && slot_busy_q[1] && slot_write_q[1]) begin
        slot_busy_q[1] <= 1'b0;
        mst1_rsp_valid <= 1'b1;
        mst1_rsp_err   <= b_error;
      end
      if (r_fire && r_port && slot_busy_q[1] && !slot_write_q[1]) begin
        slot_busy_q[1] <= 1'b0;
        mst1_rsp_valid <= 1'b1;
        mst1_rsp_rdata <= axi_rdata;
        mst1_rsp_err   <= r_error;
      end

      // slverr and decerr, port 0 first when both fail together
      if ((b_fire && b_error) || (r_fire && r_error)) begin
        mst_fault_err <= 1'b1;
        if ((b_fire && b_error && !b_port) || (r_fire && r_error && !r_port)) begin
          mst_fault_addr <= slot_addr_q[0];
        end else begin
          mst_fault_addr <= slot_addr_q[1];
        end
      end
    end
  end

endmodule
