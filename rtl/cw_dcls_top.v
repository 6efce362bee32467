module cw_dcls_top (
    clk,
    por_n,
    rst_n,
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
    axi_rready,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq_ext,
    irq_timer,
    irq_soft,
    debug_req,
    mtime,
    fault_irq,
    err_pin,
    safe_state
);

`include "cw_params.vh"
`include "cw_arch.vh"
`include "cw_regmap.vh"
`include "cw_fault.vh"

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // axi4 master, write address
  output wire [CW_AXI_ID_W-1:0] axi_awid;
  output wire [CW_ADDR_W-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_awlock;
  output wire [3:0] axi_awcache;
  output wire [2:0] axi_awprot;
  output wire [3:0] axi_awqos;
  output wire axi_awvalid;
  input wire axi_awready;

  // axi4 master, write data
  output wire [CW_AXI_DATA_W-1:0] axi_wdata;
  output wire [CW_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire axi_wvalid;
  input wire axi_wready;

  // axi4 master, write response
  input wire [CW_AXI_ID_W-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;

  // axi4 master, read address
  output wire [CW_AXI_ID_W-1:0] axi_arid;
  output wire [CW_ADDR_W-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arlock;
  output wire [3:0] axi_arcache;
  output wire [2:0] axi_arprot;
  output wire [3:0] axi_arqos;
  output wire axi_arvalid;
  input wire axi_arready;

  // axi4 master, read data
  input wire [CW_AXI_ID_W-1:0] axi_rid;
  input wire [CW_AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;

  // apb slave
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CW_APB_ADDR_W-1:0] apb_paddr;
  input wire [CW_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire apb_pready;
  output wire [CW_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // per-hart interrupts and debug request, hart 1 used in split mode
  input wire [1:0] irq_ext;
  input wire [1:0] irq_timer;
  input wire [1:0] irq_soft;
  input wire [1:0] debug_req;
  input wire [CW_XLEN-1:0] mtime;

  // safety outputs
  output wire fault_irq;
  output wire err_pin;
  output wire safe_state;

endmodule
