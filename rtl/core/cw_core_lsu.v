module cw_core_lsu (
    clk,
    rst_n,
    ctl_flush,
    lsu_store_issue,
    lsu_load_issue_m,
    lsu_load_issue_e,
    lsu_kill,
    lsu_dev_issue,
    em_addr,
    em_size,
    em_amo_op,
    em_store,
    em_wdata,
    ex_agen,
    de_mem_size,
    dev_priv_m,
    dmem_req_valid,
    dmem_req_addr,
    dmem_req_size,
    dmem_req_write,
    dmem_req_amo,
    dmem_req_wdata,
    dmem_req_ready,
    dmem_rsp_valid,
    dev_req_valid,
    dev_req_addr,
    dev_req_size,
    dev_req_write,
    dev_req_wdata,
    dev_req_priv,
    dev_rsp_valid,
    lsu_free,
    lsu_m_accept,
    lsu_w_accept,
    lsu_w_pending,
    lsu_w_read,
    lsu_dev_free,
    lsu_dev_busy,
    lsu_rsp_live,
    lsu_busy
);

  `include "cw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_flush;

  // request sources: a store or amo leaving memory, a load waiting in memory and a load leaving
  // execute
  input wire lsu_store_issue;
  input wire lsu_load_issue_m;
  input wire lsu_load_issue_e;
  input wire lsu_kill;
  input wire lsu_dev_issue;
  input wire [CW_ADDR_W-1:0] em_addr;
  input wire [CW_SIZE_W-1:0] em_size;
  input wire [CW_AMO_OP_W-1:0] em_amo_op;
  input wire em_store;
  input wire [CW_XLEN-1:0] em_wdata;
  input wire [CW_ADDR_W-1:0] ex_agen;
  input wire [CW_SIZE_W-1:0] de_mem_size;
  input wire dev_priv_m;

  output wire dmem_req_valid;
  output wire [CW_ADDR_W-1:0] dmem_req_addr;
  output wire [CW_SIZE_W-1:0] dmem_req_size;
  output wire dmem_req_write;
  output wire [CW_AMO_OP_W-1:0] dmem_req_amo;
  output wire [CW_XLEN-1:0] dmem_req_wdata;
  input wire dmem_req_ready;
  input wire dmem_rsp_valid;

  output wire dev_req_valid;
  output wire [CW_ADDR_W-1:0] dev_req_addr;
  output wire [CW_SIZE_W-1:0] dev_req_size;
  output wire dev_req_write;
  output wire [CW_XLEN-1:0] dev_req_wdata;
  output wire dev_req_priv;
  input wire dev_rsp_valid;

  output wire lsu_free;
  output wire lsu_m_accept;
  output wire lsu_w_accept;
  output wire lsu_w_pending;
  output wire lsu_w_read;
  output wire lsu_dev_free;
  output wire lsu_dev_busy;
  output wire lsu_rsp_live;
  output wire lsu_busy;

  // data request register, owned by the load in memory or the store in writeback
  reg dreq_valid_q;
  reg [CW_ADDR_W-1:0] dreq_addr_q;
  reg [CW_SIZE_W-1:0] dreq_size_q;
  reg dreq_write_q;
  reg [CW_AMO_OP_W-1:0] dreq_amo_q;
  reg [CW_XLEN-1:0] dreq_wdata_q;
  reg dreq_read_q;
  reg dreq_owner_w_q;
  reg dreq_live_q;

  // responses come back exactly two cycles after acceptance
  reg rsp_s1_q;
  reg rsp_s2_q;
  reg dmem_flight_s1_q;
  reg dmem_flight_s2_q;

  // device request register, held until the response
  reg dev_valid_q;
  reg [CW_ADDR_W-1:0] dev_addr_q;
  reg [CW_SIZE_W-1:0] dev_size_q;
  reg dev_write_q;
  reg [CW_XLEN-1:0] dev_wdata_q;
  reg dev_priv_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dreq_valid_q <= 1'b0;
      dreq_addr_q <= {CW_ADDR_W{1'b0}};
      dreq_size_q <= {CW_SIZE_W{1'b0}};
      dreq_write_q <= 1'b0;
      dreq_amo_q <= CW_AMO_NONE;
      dreq_wdata_q <= {CW_XLEN{1'b0}};
      dreq_read_q <= 1'b0;
      dreq_owner_w_q <= 1'b0;
      dreq_live_q <= 1'b0;
    end else if (ctl_flush) begin
      dreq_valid_q <= 1'b0;
      dreq_addr_q <= {CW_ADDR_W{1'b0}};
      dreq_size_q <= {CW_SIZE_W{1'b0}};
      dreq_write_q <= 1'b0;
      dreq_amo_q <= CW_AMO_NONE;
      dreq_wdata_q <= {CW_XLEN{1'b0}};
      dreq_read_q <= 1'b0;
      dreq_owner_w_q <= 1'b0;
      dreq_live_q <= 1'b0;
    end else if (lsu_store_issue) begin
      dreq_valid_q <= 1'b1;
      dreq_addr_q <= em_addr;
      dreq_size_q <= em_size;
      dreq_write_q <= (em_amo_op == CW_AMO_NONE);
      dreq_amo_q <= em_amo_op;
      dreq_wdata_q <= em_wdata;
      dreq_read_q <= (em_amo_op != CW_AMO_NONE);
      dreq_owner_w_q <= 1'b1;
      dreq_live_q <= 1'b1;
    end else if (lsu_load_issue_m || lsu_load_issue_e) begin
      dreq_valid_q <= 1'b1;
      dreq_addr_q <= lsu_load_issue_m ? em_addr : ex_agen;
      dreq_size_q <= lsu_load_issue_m ? em_size : de_mem_size;
      dreq_write_q <= 1'b0;
      dreq_amo_q <= CW_AMO_NONE;
      dreq_wdata_q <= {CW_XLEN{1'b0}};
      dreq_read_q <= 1'b1;
      dreq_owner_w_q <= 1'b0;
      dreq_live_q <= 1'b1;
    end else if (dreq_valid_q && dmem_req_ready) begin
      dreq_valid_q <= 1'b0;
      dreq_addr_q <= {CW_ADDR_W{1'b0}};
      dreq_size_q <= {CW_SIZE_W{1'b0}};
      dreq_write_q <= 1'b0;
      dreq_amo_q <= CW_AMO_NONE;
      dreq_wdata_q <= {CW_XLEN{1'b0}};
      dreq_read_q <= 1'b0;
      dreq_owner_w_q <= 1'b0;
      dreq_live_q <= 1'b0;
    end else if (lsu_kill && !dreq_owner_w_q) begin
      // the load that owns a pending request has left, its response will be dropped
      dreq_live_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_s1_q <= 1'b0;
      rsp_s2_q <= 1'b0;
      dmem_flight_s1_q <= 1'b0;
      dmem_flight_s2_q <= 1'b0;
    end else if (ctl_flush) begin
      rsp_s1_q <= 1'b0;
      rsp_s2_q <= 1'b0;
      dmem_flight_s1_q <= 1'b0;
      dmem_flight_s2_q <= 1'b0;
    end else begin
      dmem_flight_s1_q <= dreq_valid_q && dmem_req_ready && dreq_read_q;
      dmem_flight_s2_q <= dmem_flight_s1_q;
      rsp_s1_q <= dreq_valid_q && dmem_req_ready && dreq_read_q && dreq_live_q &&
          !(lsu_kill && !dreq_owner_w_q);
      rsp_s2_q <= rsp_s1_q && !lsu_kill;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_valid_q <= 1'b0;
      dev_addr_q  <= {CW_ADDR_W{1'b0}};
      dev_size_q  <= {CW_SIZE_W{1'b0}};
      dev_write_q <= 1'b0;
      dev_wdata_q <= {CW_XLEN{1'b0}};
      dev_priv_q  <= 1'b0;
    end else if (ctl_flush || (dev_valid_q && dev_rsp_valid && !lsu_dev_issue)) begin
      dev_valid_q <= 1'b0;
      dev_addr_q  <= {CW_ADDR_W{1'b0}};
      dev_size_q  <= {CW_SIZE_W{1'b0}};
      dev_write_q <= 1'b0;
      dev_wdata_q <= {CW_XLEN{1'b0}};
      dev_priv_q  <= 1'b0;
    end else if (lsu_dev_issue) begin
      dev_valid_q <= 1'b1;
      dev_addr_q  <= em_addr;
      dev_size_q  <= em_size;
      dev_write_q <= em_store;
      dev_wdata_q <= em_store ? em_wdata : {CW_XLEN{1'b0}};
      dev_priv_q  <= dev_priv_m;
    end
  end

  assign lsu_free = !dreq_valid_q || dmem_req_ready;
  assign lsu_m_accept = dreq_valid_q && !dreq_owner_w_q && dreq_live_q && dmem_req_ready;
  assign lsu_w_accept = dreq_valid_q && dreq_owner_w_q && dmem_req_ready;
  assign lsu_w_pending = dreq_valid_q && dreq_owner_w_q;
  assign lsu_w_read = dreq_read_q;
  assign lsu_dev_free = !dev_valid_q || dev_rsp_valid;
  assign lsu_dev_busy = dev_valid_q;
  assign lsu_rsp_live = rsp_s2_q && dmem_rsp_valid;
  assign lsu_busy = dreq_valid_q || dmem_flight_s1_q || dmem_flight_s2_q || dev_valid_q;

  assign dmem_req_valid = dreq_valid_q;
  assign dmem_req_addr = dreq_addr_q;
  assign dmem_req_size = dreq_size_q;
  assign dmem_req_write = dreq_write_q;
  assign dmem_req_amo = dreq_amo_q;
  assign dmem_req_wdata = dreq_wdata_q;

  assign dev_req_valid = dev_valid_q;
  assign dev_req_addr = dev_addr_q;
  assign dev_req_size = dev_size_q;
  assign dev_req_write = dev_write_q;
  assign dev_req_wdata = dev_wdata_q;
  assign dev_req_priv = dev_priv_q;

endmodule
