module cw_tcm_fetch #(
    parameter TCM_ID = 0
) (
    clk,
    rst_n,
    fetch_accept,
    fetch_req_refuse,
    fetch_req_addr,
    bank_rdata,
    merge_valid,
    merge_row,
    merge_data,
    fetch_rsp_valid,
    fetch_rsp_data,
    fetch_rsp_err,
    fetch_rep_corr,
    fetch_rep_uncorr,
    fetch_rep_addr
);

  `include "cw_params.vh"

  input wire clk;
  input wire rst_n;

  // accepted request
  input wire fetch_accept;
  input wire fetch_req_refuse;
  input wire [CW_TCM_WORD_ADDR_W-1:0] fetch_req_addr;

  // bank read data and merge writes of this cycle
  input wire [CW_TCM_BANKS*CW_TCM_CODE_W-1:0] bank_rdata;
  input wire [CW_TCM_BANKS-1:0] merge_valid;
  input wire [CW_TCM_BANKS*CW_TCM_ROW_W-1:0] merge_row;
  input wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_data;

  // response
  output wire fetch_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] fetch_rsp_data;
  output wire fetch_rsp_err;

  // error report
  output wire fetch_rep_corr;
  output wire fetch_rep_uncorr;
  output wire [CW_TCM_WORD_ADDR_W-1:0] fetch_rep_addr;

  reg fetch_valid_s1;
  reg fetch_refuse_s1;
  wire fetch_read_s1;
  reg [CW_TCM_WORD_ADDR_W-1:0] fetch_word_s1;
  wire [CW_TCM_DATA_W-1:0] fetch_data_s1;
  wire fetch_single_s1;
  wire fetch_double_s1;

  reg fetch_valid_s2;
  reg fetch_refuse_s2;
  reg fetch_corr_s2;
  reg fetch_uncorr_s2;
  reg [CW_TCM_WORD_ADDR_W-1:0] fetch_word_s2;
  reg [CW_TCM_DATA_W-1:0] fetch_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_s1  <= 1'b0;
      fetch_refuse_s1 <= 1'b0;
    end else begin
      fetch_valid_s1  <= fetch_accept;
      fetch_refuse_s1 <= fetch_accept & fetch_req_refuse;
    end
  end

  always @(posedge clk) begin
    if (fetch_accept) begin
      fetch_word_s1 <= fetch_req_addr;
    end
  end

  assign fetch_read_s1 = fetch_valid_s1 & ~fetch_refuse_s1;

  cw_tcm_read #(
      .TCM_ID(TCM_ID)
  ) u_read (
      .rd_bank(fetch_word_s1[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W]),
      .rd_row(fetch_word_s1[CW_TCM_ROW_W-1:0]),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .rd_data(fetch_data_s1),
      .rd_single(fetch_single_s1),
      .rd_double(fetch_double_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_s2  <= 1'b0;
      fetch_refuse_s2 <= 1'b0;
      fetch_corr_s2   <= 1'b0;
      fetch_uncorr_s2 <= 1'b0;
    end else begin
      fetch_valid_s2  <= fetch_valid_s1;
      fetch_refuse_s2 <= fetch_refuse_s1;
      fetch_corr_s2   <= fetch_read_s1 & fetch_single_s1;
      fetch_uncorr_s2 <= fetch_read_s1 & fetch_double_s1;
    end
  end

  always @(posedge clk) begin
    fetch_word_s2 <= fetch_word_s1;
    fetch_data_s2 <= fetch_data_s1;
  end

  assign fetch_rsp_valid  = fetch_valid_s2;
  assign fetch_rsp_data   = fetch_data_s2;
  assign fetch_rsp_err    = fetch_uncorr_s2 | fetch_refuse_s2;

  assign fetch_rep_corr   = fetch_corr_s2;
  assign fetch_rep_uncorr = fetch_uncorr_s2;
  assign fetch_rep_addr   = fetch_word_s2;

endmodule
