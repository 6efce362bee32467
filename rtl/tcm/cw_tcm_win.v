module cw_tcm_win #(
    parameter TCM_ID = 0
) (
    clk,
    rst_n,
    win_accept,
    win_req_write,
    win_req_addr,
    win_req_wdata,
    win_req_strb,
    win_req_inject,
    bank_rdata,
    merge_valid,
    merge_row,
    merge_data,
    win_rsp_valid,
    win_rsp_rdata,
    win_rsp_err,
    win_write_s1,
    win_inject_s1,
    win_bank_s1,
    win_wr_valid,
    win_wr_addr,
    win_wr_data,
    win_wr_flip,
    win_rep_corr,
    win_rep_uncorr,
    win_rep_addr
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_tcm_defs.vh"

  localparam BYTE_W = 8;

  input wire clk;
  input wire rst_n;

  // accepted request
  input wire win_accept;
  input wire win_req_write;
  input wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  input wire [CW_TCM_WIN_DATA_W-1:0] win_req_wdata;
  input wire [CW_TCM_WIN_STRB_W-1:0] win_req_strb;
  input wire [CW_TCM_INJECT_W-1:0] win_req_inject;

  // bank read data and merge writes of this cycle
  input wire [CW_TCM_BANKS*CW_TCM_CODE_W-1:0] bank_rdata;
  input wire [CW_TCM_BANKS-1:0] merge_valid;
  input wire [CW_TCM_BANKS*CW_TCM_ROW_W-1:0] merge_row;
  input wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_data;

  // response
  output wire win_rsp_valid;
  output wire [CW_TCM_WIN_DATA_W-1:0] win_rsp_rdata;
  output wire win_rsp_err;

  // read-modify-write in flight
  output wire win_write_s1;
  output wire win_inject_s1;
  output wire [CW_TCM_BANK_SEL_W-1:0] win_bank_s1;
  output wire win_wr_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] win_wr_addr;
  output wire [CW_TCM_DATA_W-1:0] win_wr_data;
  output wire [CW_TCM_DATA_W-1:0] win_wr_flip;

  // error report
  output wire win_rep_corr;
  output wire win_rep_uncorr;
  output wire [CW_TCM_WORD_ADDR_W-1:0] win_rep_addr;

  reg win_valid_s1;
  reg win_kind_write_s1;
  reg [CW_TCM_WIN_ADDR_W-1:0] win_addr_s1;
  reg [CW_TCM_WIN_DATA_W-1:0] win_wdata_s1;
  reg [CW_TCM_WIN_STRB_W-1:0] win_strb_s1;
  reg [CW_TCM_INJECT_W-1:0] win_inject_s1_q;

  wire [CW_TCM_WORD_ADDR_W-1:0] win_word_s1;
  wire win_half_s1;
  wire [CW_TCM_DATA_W-1:0] win_old_s1;
  wire win_single_s1;
  wire win_double_s1;
  wire [2*CW_TCM_WIN_STRB_W-1:0] win_byte_mask_s1;
  wire [CW_TCM_DATA_W-1:0] win_bit_mask_s1;
  wire [CW_TCM_DATA_W-1:0] win_merged_s1;
  wire [CW_TCM_WIN_DATA_W-1:0] win_half_flip_s1;
  wire win_perform_s1;

  reg win_rsp_valid_s2;
  reg win_wr_s2;
  reg win_corr_s2;
  reg win_uncorr_s2;
  reg [CW_TCM_WORD_ADDR_W-1:0] win_word_s2;
  reg [CW_TCM_WIN_DATA_W-1:0] win_rdata_s2;
  reg [CW_TCM_DATA_W-1:0] win_data_s2;
  reg [CW_TCM_DATA_W-1:0] win_flip_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s1 <= 1'b0;
    end else begin
      win_valid_s1 <= win_accept;
    end
  end

  always @(posedge clk) begin
    if (win_accept) begin
      win_kind_write_s1 <= win_req_write;
      win_addr_s1 <= win_req_addr;
      win_wdata_s1 <= win_req_wdata;
      win_strb_s1 <= win_req_strb;
      win_inject_s1_q <= win_req_inject;
    end
  end

  // read, correct and forward
  assign win_word_s1   = win_addr_s1[CW_TCM_WIN_ADDR_W-1:1];
  assign win_half_s1   = win_addr_s1[0];
  assign win_bank_s1   = win_word_s1[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W];
  assign win_write_s1  = win_valid_s1 & win_kind_write_s1;
  assign win_inject_s1 = win_write_s1 & (|win_inject_s1_q);

  cw_tcm_read #(
      .TCM_ID(TCM_ID)
  ) u_read (
      .rd_bank(win_bank_s1),
      .rd_row(win_word_s1[CW_TCM_ROW_W-1:0]),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .rd_data(win_old_s1),
      .rd_single(win_single_s1),
      .rd_double(win_double_s1)
  );

  // strobe merge into the addressed half
  assign win_byte_mask_s1 = win_half_s1 ? {win_strb_s1, {CW_TCM_WIN_STRB_W{1'b0}}}
      : {{CW_TCM_WIN_STRB_W{1'b0}}, win_strb_s1};

  genvar lane;
  generate
    for (lane = 0; lane < 2 * CW_TCM_WIN_STRB_W; lane = lane + 1) begin : gen_lane
      assign win_bit_mask_s1[lane*BYTE_W+:BYTE_W] = {BYTE_W{win_byte_mask_s1[lane]}};
    end
  endgenerate

  assign win_merged_s1 = (win_old_s1 & ~win_bit_mask_s1) |
      ({win_wdata_s1, win_wdata_s1} & win_bit_mask_s1);

  // a write over an uncorrectable word goes ahead only when it covers its whole half, so that
  // the host can repair an injected double error, and the response still carries the error
  assign win_perform_s1 = win_write_s1 & (~win_double_s1 | (&win_strb_s1));

  // injected errors land in the low bits of the written half
  assign win_half_flip_s1 = win_inject_s1_q[CW_INJECT_DOUBLE] ? 32'h0000_0003
      : win_inject_s1_q[CW_INJECT_SINGLE] ? 32'h0000_0001 : 32'h0000_0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rsp_valid_s2 <= 1'b0;
      win_wr_s2 <= 1'b0;
      win_corr_s2 <= 1'b0;
      win_uncorr_s2 <= 1'b0;
    end else begin
      win_rsp_valid_s2 <= win_valid_s1;
      win_wr_s2 <= win_perform_s1;
      win_corr_s2 <= win_valid_s1 & win_single_s1;
      win_uncorr_s2 <= win_valid_s1 & win_double_s1;
    end
  end

  always @(posedge clk) begin
    win_word_s2 <= win_word_s1;
    win_rdata_s2 <= win_half_s1 ? win_old_s1[CW_TCM_DATA_W-1:CW_TCM_WIN_DATA_W]
        : win_old_s1[CW_TCM_WIN_DATA_W-1:0];
    win_data_s2 <= win_merged_s1;
    win_flip_s2 <= win_half_s1 ? {win_half_flip_s1, {CW_TCM_WIN_DATA_W{1'b0}}}
        : {{CW_TCM_WIN_DATA_W{1'b0}}, win_half_flip_s1};
  end

  assign win_rsp_valid = win_rsp_valid_s2;
  assign win_rsp_rdata = win_rdata_s2;
  assign win_rsp_err = win_uncorr_s2;

  assign win_wr_valid = win_wr_s2;
  assign win_wr_addr = win_word_s2;
  assign win_wr_data = win_data_s2;
  assign win_wr_flip = win_flip_s2;

  assign win_rep_corr = win_corr_s2;
  assign win_rep_uncorr = win_uncorr_s2;
  assign win_rep_addr = win_word_s2;

endmodule
