module cw_apb_slave (
    clk,
    por_n,
    rst_n,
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
    apb_reg_valid,
    apb_reg_write,
    apb_reg_addr,
    apb_reg_wdata,
    apb_reg_strb,
    apb_reg_rdata,
    apb_reg_err,
    cfg_run,
    cfg_ecc_inject,
    stat_init_done,
    win_inject_clear,
    win_req_valid,
    win_req_ready,
    win_req_write,
    win_req_tcm,
    win_req_addr,
    win_req_wdata,
    win_req_strb,
    win_req_inject,
    win_rsp_valid,
    win_rsp_rdata,
    win_rsp_err
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  localparam WIN_ADDR_LSB = 2;

  // transfer states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQ = 2'd1;
  localparam [STATE_W-1:0] ST_RSP = 2'd2;
  localparam [STATE_W-1:0] ST_DONE = 2'd3;

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // apb
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CW_APB_ADDR_W-1:0] apb_paddr;
  input wire [CW_APB_DATA_W-1:0] apb_pwdata;
  input wire [CW_APB_STRB_W-1:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // protection attributes are not checked, the island has no secure or privileged split on apb
  input wire [CW_APB_PROT_W-1:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg apb_pready;
  output reg [CW_APB_DATA_W-1:0] apb_prdata;
  output reg apb_pslverr;

  // register block
  output wire apb_reg_valid;
  output wire apb_reg_write;
  output wire [CW_REG_OFFSET_W-1:0] apb_reg_addr;
  output wire [CW_APB_DATA_W-1:0] apb_reg_wdata;
  output wire [CW_APB_STRB_W-1:0] apb_reg_strb;
  input wire [CW_APB_DATA_W-1:0] apb_reg_rdata;
  input wire apb_reg_err;

  // window permission and ecc injection
  input wire cfg_run;
  input wire [CW_INJECT_W-1:0] cfg_ecc_inject;
  input wire stat_init_done;
  output wire win_inject_clear;

  // tcm window
  output wire win_req_valid;
  input wire win_req_ready;
  output reg win_req_write;
  output reg win_req_tcm;
  output reg [CW_TCM_OFFSET_W-1:WIN_ADDR_LSB] win_req_addr;
  output reg [CW_APB_DATA_W-1:0] win_req_wdata;
  output reg [CW_APB_STRB_W-1:0] win_req_strb;
  output reg [CW_INJECT_W-1:0] win_req_inject;
  input wire win_rsp_valid;
  input wire [CW_APB_DATA_W-1:0] win_rsp_rdata;
  input wire win_rsp_err;

  reg [STATE_W-1:0] apb_state_q;
  reg win_valid_q;
  reg func_live_q;

  wire apb_setup;
  wire apb_done;
  wire apb_in_window;
  wire apb_in_regs;
  wire win_allowed;
  wire win_fire;

  // decode in the setup cycle
  assign apb_setup = apb_psel && !apb_penable && (apb_state_q == ST_IDLE);
  assign apb_done = apb_psel && apb_penable && apb_pready;
  assign apb_in_window = (apb_paddr[CW_APB_ADDR_W-1:CW_TCM_OFFSET_W+1] ==
      {(CW_APB_ADDR_W - CW_TCM_OFFSET_W - 1) {1'b0}});
  assign apb_in_regs = (apb_paddr[CW_APB_ADDR_W-1:CW_REG_OFFSET_W] ==
      CW_APB_REGS_BASE[CW_APB_ADDR_W-1:CW_REG_OFFSET_W]);

  // window writes only in boot hold, reads any time after init, nothing while the tcm is in reset
  assign win_allowed = rst_n && stat_init_done && !(apb_pwrite && cfg_run);

  assign apb_reg_valid = apb_setup && apb_in_regs;
  assign apb_reg_write = apb_pwrite;
  assign apb_reg_addr = apb_paddr[CW_REG_OFFSET_W-1:0];
  assign apb_reg_wdata = apb_pwdata;
  assign apb_reg_strb = apb_pstrb;

  // The request is masked by a flop of the functional domain instead of the reset net, so no path
  // runs from the reset tree into the tcm. rst_n is released at a clock edge and no request is set
  // up in that cycle, so the flop's one-cycle lag never masks a request.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_live_q <= 1'b0;
    end else begin
      func_live_q <= 1'b1;
    end
  end

  assign win_req_valid = win_valid_q && func_live_q;
  assign win_fire = win_req_valid && win_req_ready;
  assign win_inject_clear = win_fire && win_req_write;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      apb_state_q <= ST_IDLE;
      apb_pready <= 1'b0;
      apb_prdata <= {CW_APB_DATA_W{1'b0}};
      apb_pslverr <= 1'b0;
      win_valid_q <= 1'b0;
      win_req_write <= 1'b0;
      win_req_tcm <= 1'b0;
      win_req_addr <= {(CW_TCM_OFFSET_W - WIN_ADDR_LSB) {1'b0}};
      win_req_wdata <= {CW_APB_DATA_W{1'b0}};
      win_req_strb <= {CW_APB_STRB_W{1'b0}};
      win_req_inject <= {CW_INJECT_W{1'b0}};
    end else begin
      case (apb_state_q)
        ST_IDLE: begin
          if (apb_setup) begin
            if (apb_in_window && win_allowed) begin
              apb_state_q <= ST_REQ;
              win_valid_q <= 1'b1;
              win_req_write <= apb_pwrite;
              win_req_tcm <= apb_paddr[CW_TCM_OFFSET_W];
              win_req_addr <= apb_paddr[CW_TCM_OFFSET_W-1:WIN_ADDR_LSB];
              win_req_wdata <= apb_pwdata;
              win_req_strb <= apb_pwrite ? apb_pstrb : {CW_APB_STRB_W{1'b0}};
              win_req_inject <= apb_pwrite ? cfg_ecc_inject : {CW_INJECT_W{1'b0}};
            end else begin
              apb_state_q <= ST_DONE;
              apb_pready <= 1'b1;
              apb_prdata <= (apb_in_regs && !apb_pwrite && !apb_reg_err) ? apb_reg_rdata :
                  {CW_APB_DATA_W{1'b0}};
              apb_pslverr <= apb_in_regs ? apb_reg_err : 1'b1;
            end
          end else if (apb_psel && apb_penable) begin
            // an access phase whose setup fell into the power-on reset is refused, so the
            // master is never left waiting
            apb_state_q <= ST_DONE;
            apb_pready  <= 1'b1;
            apb_prdata  <= {CW_APB_DATA_W{1'b0}};
            apb_pslverr <= 1'b1;
          end
        end
        ST_REQ: begin
          if (!rst_n) begin
            apb_state_q <= ST_DONE;
            win_valid_q <= 1'b0;
            apb_pready  <= 1'b1;
            apb_prdata  <= {CW_APB_DATA_W{1'b0}};
            apb_pslverr <= 1'b1;
          end else if (win_fire) begin
            apb_state_q <= ST_RSP;
            win_valid_q <= 1'b0;
          end
        end
        ST_RSP: begin
          if (!rst_n || win_rsp_valid) begin
            apb_state_q <= ST_DONE;
            apb_pready <= 1'b1;
            apb_prdata <= (rst_n && !win_rsp_err && !win_req_write) ? win_rsp_rdata :
                {CW_APB_DATA_W{1'b0}};
            apb_pslverr <= !rst_n || win_rsp_err;
          end
        end
        default: begin
          if (apb_done) begin
            apb_state_q <= ST_IDLE;
            apb_pready  <= 1'b0;
            apb_prdata  <= {CW_APB_DATA_W{1'b0}};
            apb_pslverr <= 1'b0;
          end
        end
      endcase
    end
  end

endmodule
