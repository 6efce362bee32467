module cw_tcm_scrub #(
    parameter TCM_ID = 0
) (
    clk,
    rst_n,
    scrub_en,
    scrub_interval,
    scrub_req_valid,
    scrub_req_addr,
    scrub_accept,
    bank_rdata,
    merge_valid,
    merge_row,
    merge_data,
    scrub_valid_s1,
    scrub_bank_s1,
    scrub_wr_valid,
    scrub_wr_addr,
    scrub_wr_data,
    scrub_rep_corr,
    scrub_rep_uncorr,
    scrub_rep_addr
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  input wire clk;
  input wire rst_n;

  // configuration
  input wire scrub_en;
  input wire [CW_TCM_SCRUB_CNT_W-1:0] scrub_interval;

  // request to the bank arbiter
  output wire scrub_req_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] scrub_req_addr;
  input wire scrub_accept;

  // bank read data and merge writes of this cycle
  input wire [CW_TCM_BANKS*CW_TCM_CODE_W-1:0] bank_rdata;
  input wire [CW_TCM_BANKS-1:0] merge_valid;
  input wire [CW_TCM_BANKS*CW_TCM_ROW_W-1:0] merge_row;
  input wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_data;

  // write-back of a corrected word
  output wire scrub_valid_s1;
  output wire [CW_TCM_BANK_SEL_W-1:0] scrub_bank_s1;
  output wire scrub_wr_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] scrub_wr_addr;
  output wire [CW_TCM_DATA_W-1:0] scrub_wr_data;

  // error report
  output wire scrub_rep_corr;
  output wire scrub_rep_uncorr;
  output wire [CW_TCM_WORD_ADDR_W-1:0] scrub_rep_addr;

  reg [CW_TCM_SCRUB_CNT_W-1:0] scrub_count_q;
  reg scrub_pending_q;
  reg [CW_TCM_WORD_ADDR_W-1:0] scrub_next_q;
  wire [CW_TCM_SCRUB_CNT_W-1:0] scrub_limit;
  wire scrub_tick;

  reg scrub_valid_s1_q;
  reg [CW_TCM_WORD_ADDR_W-1:0] scrub_word_s1;
  wire [CW_TCM_DATA_W-1:0] scrub_data_s1;
  wire scrub_single_s1;
  wire scrub_double_s1;

  reg scrub_wr_s2;
  reg scrub_uncorr_s2;
  reg [CW_TCM_WORD_ADDR_W-1:0] scrub_word_s2;
  reg [CW_TCM_DATA_W-1:0] scrub_data_s2;

  // interval timer, an interval of zero behaves as one
  assign scrub_limit = (scrub_interval == {CW_TCM_SCRUB_CNT_W{1'b0}}) ? {CW_TCM_SCRUB_CNT_W{1'b0}}
      : scrub_interval - 1'b1;
  assign scrub_tick = scrub_en & (scrub_count_q >= scrub_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_count_q   <= {CW_TCM_SCRUB_CNT_W{1'b0}};
      scrub_pending_q <= 1'b0;
    end else begin
      if (!scrub_en || scrub_tick) begin
        scrub_count_q <= {CW_TCM_SCRUB_CNT_W{1'b0}};
      end else begin
        scrub_count_q <= scrub_count_q + 1'b1;
      end

      if (!scrub_en) begin
        scrub_pending_q <= 1'b0;
      end else if (scrub_tick) begin
        scrub_pending_q <= 1'b1;
      end else if (scrub_accept) begin
        scrub_pending_q <= 1'b0;
      end
    end
  end

  // word walk, bank after bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_next_q <= {CW_TCM_WORD_ADDR_W{1'b0}};
    end else if (scrub_accept) begin
      scrub_next_q <= scrub_next_q + 1'b1;
    end
  end

  assign scrub_req_valid = scrub_pending_q;
  assign scrub_req_addr  = scrub_next_q;

  // read and check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_s1_q <= 1'b0;
    end else begin
      scrub_valid_s1_q <= scrub_accept;
    end
  end

  always @(posedge clk) begin
    if (scrub_accept) begin
      scrub_word_s1 <= scrub_next_q;
    end
  end

  assign scrub_valid_s1 = scrub_valid_s1_q;
  assign scrub_bank_s1  = scrub_word_s1[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W];

  cw_tcm_read #(
      .TCM_ID(TCM_ID)
  ) u_read (
      .rd_bank(scrub_bank_s1),
      .rd_row(scrub_word_s1[CW_TCM_ROW_W-1:0]),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .rd_data(scrub_data_s1),
      .rd_single(scrub_single_s1),
      .rd_double(scrub_double_s1)
  );

  // write back a corrected word, leave an uncorrectable one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wr_s2 <= 1'b0;
      scrub_uncorr_s2 <= 1'b0;
    end else begin
      scrub_wr_s2 <= scrub_valid_s1_q & scrub_single_s1;
      scrub_uncorr_s2 <= scrub_valid_s1_q & scrub_double_s1;
    end
  end

  always @(posedge clk) begin
    scrub_word_s2 <= scrub_word_s1;
    scrub_data_s2 <= scrub_data_s1;
  end

  assign scrub_wr_valid = scrub_wr_s2;
  assign scrub_wr_addr = scrub_word_s2;
  assign scrub_wr_data = scrub_data_s2;

  assign scrub_rep_corr = scrub_wr_s2;
  assign scrub_rep_uncorr = scrub_uncorr_s2;
  assign scrub_rep_addr = scrub_word_s2;

endmodule
