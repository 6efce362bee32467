module cw_gate_rec (
    clk,
    rst_n,
    rec_commit,
    rec_commit_addr,
    rec_commit_size,
    rec_commit_write,
    rec_commit_wdata,
    rec_commit_priv,
    rec_commit_tag,
    rec_retire,
    rec_resp,
    rec_resp_rdata,
    rec_resp_err,
    rec_valid,
    rec_done,
    rec_addr,
    rec_size,
    rec_write,
    rec_wdata,
    rec_priv,
    rec_rdata,
    rec_err,
    rec_tag,
    rec_single,
    rec_double
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  parameter TAG_W = 8;

  // record words, each with its own check byte
  localparam WORD_W = CW_TCM_DATA_W;
  localparam CHECK_W = CW_TCM_CHECK_W;
  localparam INDEX_W = CW_REC_IDX_W;
  localparam [INDEX_W-1:0] IDX_REQ = CW_REC_REQ;
  localparam [INDEX_W-1:0] IDX_WDATA = CW_REC_WDATA;
  localparam [INDEX_W-1:0] IDX_RDATA = CW_REC_RDATA;
  localparam [INDEX_W-1:0] IDX_RSP = CW_REC_RSP;

  // request word layout
  localparam REQ_ADDR_LSB = 0;
  localparam REQ_SIZE_LSB = CW_ADDR_W;
  localparam REQ_WRITE_BIT = REQ_SIZE_LSB + CW_SIZE_W;
  localparam REQ_PRIV_BIT = REQ_WRITE_BIT + 1;
  localparam REQ_TAG_LSB = REQ_PRIV_BIT + 1;
  localparam REQ_VALID_BIT = REQ_TAG_LSB + TAG_W;
  localparam REQ_W = REQ_VALID_BIT + 1;

  // response word layout
  localparam RSP_DONE_BIT = 0;
  localparam RSP_ERR_BIT = 1;
  localparam RSP_W = 2;

  // check byte of a word at a record index, for constants
  function [CHECK_W-1:0] record_check;
    input [WORD_W-1:0] data;
    input [INDEX_W-1:0] index;
    integer row;
    begin
      for (row = 0; row < CHECK_W; row = row + 1) begin
        record_check[row] = (^(data & cw_secded_data_row(row))) ^
            (^({{(CW_SECDED_MASK_W - INDEX_W) {1'b0}}, index} & cw_secded_addr_row(row)));
      end
    end
  endfunction

  // coded empty request word, loaded by the reset and the retirement
  localparam [REQ_W-1:0] REQ_EMPTY = {REQ_W{1'b0}};
  localparam [CHECK_W-1:0] REQ_EMPTY_CHECK = record_check(
      {{(WORD_W - REQ_W) {1'b0}}, REQ_EMPTY}, IDX_REQ
  );

  input wire clk;
  input wire rst_n;

  // write at commit
  input wire rec_commit;
  input wire [CW_ADDR_W-1:0] rec_commit_addr;
  input wire [CW_SIZE_W-1:0] rec_commit_size;
  input wire rec_commit_write;
  input wire [CW_XLEN-1:0] rec_commit_wdata;
  input wire rec_commit_priv;
  input wire [TAG_W-1:0] rec_commit_tag;

  // a validation retires the record, a commit in the same cycle wins
  input wire rec_retire;

  // write at response
  input wire rec_resp;
  input wire [CW_XLEN-1:0] rec_resp_rdata;
  input wire rec_resp_err;

  // decoded from the stored words in the same cycle, check flags one bit per word
  output wire rec_valid;
  output wire rec_done;
  output wire [CW_ADDR_W-1:0] rec_addr;
  output wire [CW_SIZE_W-1:0] rec_size;
  output wire rec_write;
  output wire [CW_XLEN-1:0] rec_wdata;
  output wire rec_priv;
  output wire [CW_XLEN-1:0] rec_rdata;
  output wire rec_err;
  output wire [TAG_W-1:0] rec_tag;
  output wire [CW_REC_WORDS-1:0] rec_single;
  output wire [CW_REC_WORDS-1:0] rec_double;

  reg [REQ_W-1:0] rec_req_q;
  reg [CHECK_W-1:0] rec_req_check_q;
  reg [WORD_W-1:0] rec_wdata_q;
  reg [CHECK_W-1:0] rec_wdata_check_q;
  reg [WORD_W-1:0] rec_rdata_q;
  reg [CHECK_W-1:0] rec_rdata_check_q;
  reg [RSP_W-1:0] rec_rsp_q;
  reg [CHECK_W-1:0] rec_rsp_check_q;

  wire [REQ_W-1:0] enc_req_word;
  wire [WORD_W-1:0] enc_rdata_word;
  wire [RSP_W-1:0] enc_rsp_word;
  wire [CHECK_W-1:0] enc_req_check;
  wire [CHECK_W-1:0] enc_wdata_check;
  wire [CHECK_W-1:0] enc_rdata_check;
  wire [CHECK_W-1:0] enc_rsp_check;

  wire [WORD_W-1:0] dec_req_word;
  wire [WORD_W-1:0] dec_wdata_word;
  wire [WORD_W-1:0] dec_rdata_word;
  wire [WORD_W-1:0] dec_rsp_word;
  wire dec_req_single;
  wire dec_wdata_single;
  wire dec_rdata_single;
  wire dec_rsp_single;
  wire dec_req_double;
  wire dec_wdata_double;
  wire dec_rdata_double;
  wire dec_rsp_double;
  wire dec_present;

  // encode
  assign enc_req_word = {
    1'b1, rec_commit_tag, rec_commit_priv, rec_commit_write, rec_commit_size, rec_commit_addr
  };
  assign enc_rdata_word = rec_commit ? {WORD_W{1'b0}} : rec_resp_rdata;
  assign enc_rsp_word = rec_commit ? {RSP_W{1'b0}} : {rec_resp_err, 1'b1};

  cw_secded_enc #(
      .ADDR_W(INDEX_W)
  ) u_enc_req (
      .enc_data ({{(WORD_W - REQ_W) {1'b0}}, enc_req_word}),
      .enc_addr (IDX_REQ),
      .enc_check(enc_req_check)
  );

  cw_secded_enc #(
      .ADDR_W(INDEX_W)
  ) u_enc_wdata (
      .enc_data (rec_commit_wdata),
      .enc_addr (IDX_WDATA),
      .enc_check(enc_wdata_check)
  );

  cw_secded_enc #(
      .ADDR_W(INDEX_W)
  ) u_enc_rdata (
      .enc_data (enc_rdata_word),
      .enc_addr (IDX_RDATA),
      .enc_check(enc_rdata_check)
  );

  cw_secded_enc #(
      .ADDR_W(INDEX_W)
  ) u_enc_rsp (
      .enc_data ({{(WORD_W - RSP_W) {1'b0}}, enc_rsp_word}),
      .enc_addr (IDX_RSP),
      .enc_check(enc_rsp_check)
  );

  // stored words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_req_q <= REQ_EMPTY;
      rec_req_check_q <= REQ_EMPTY_CHECK;
      rec_wdata_q <= {WORD_W{1'b0}};
      rec_wdata_check_q <= {CHECK_W{1'b0}};
      rec_rdata_q <= {WORD_W{1'b0}};
      rec_rdata_check_q <= {CHECK_W{1'b0}};
      rec_rsp_q <= {RSP_W{1'b0}};
      rec_rsp_check_q <= {CHECK_W{1'b0}};
    end else begin
      if (rec_commit) begin
        rec_req_q <= enc_req_word;
        rec_req_check_q <= enc_req_check;
        rec_wdata_q <= rec_commit_wdata;
        rec_wdata_check_q <= enc_wdata_check;
      end else if (rec_retire) begin
        rec_req_q <= REQ_EMPTY;
        rec_req_check_q <= REQ_EMPTY_CHECK;
      end
      if (rec_commit || rec_resp) begin
        rec_rdata_q <= enc_rdata_word;
        rec_rdata_check_q <= enc_rdata_check;
        rec_rsp_q <= enc_rsp_word;
        rec_rsp_check_q <= enc_rsp_check;
      end
    end
  end

  // decode, the syndromes are not used
  /* verilator lint_off PINCONNECTEMPTY */
  cw_secded_dec #(
      .ADDR_W(INDEX_W)
  ) u_dec_req (
      .dec_code({rec_req_check_q, {{(WORD_W - REQ_W) {1'b0}}, rec_req_q}}),
      .dec_addr(IDX_REQ),
      .dec_data(dec_req_word),
      .dec_single(dec_req_single),
      .dec_double(dec_req_double),
      .dec_syndrome()
  );

  cw_secded_dec #(
      .ADDR_W(INDEX_W)
  ) u_dec_wdata (
      .dec_code({rec_wdata_check_q, rec_wdata_q}),
      .dec_addr(IDX_WDATA),
      .dec_data(dec_wdata_word),
      .dec_single(dec_wdata_single),
      .dec_double(dec_wdata_double),
      .dec_syndrome()
  );

  cw_secded_dec #(
      .ADDR_W(INDEX_W)
  ) u_dec_rdata (
      .dec_code({rec_rdata_check_q, rec_rdata_q}),
      .dec_addr(IDX_RDATA),
      .dec_data(dec_rdata_word),
      .dec_single(dec_rdata_single),
      .dec_double(dec_rdata_double),
      .dec_syndrome()
  );

  cw_secded_dec #(
      .ADDR_W(INDEX_W)
  ) u_dec_rsp (
      .dec_code({rec_rsp_check_q, {{(WORD_W - RSP_W) {1'b0}}, rec_rsp_q}}),
      .dec_addr(IDX_RSP),
      .dec_data(dec_rsp_word),
      .dec_single(dec_rsp_single),
      .dec_double(dec_rsp_double),
      .dec_syndrome()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // an uncorrectable request word is flagged whether or not the record exists, because its valid
  // bit cannot be trusted
  // the other words carry no valid code after a reset, so they are checked only while the record
  // exists
  assign dec_present = dec_req_word[REQ_VALID_BIT] && !dec_req_double;

  // decoded view
  assign rec_valid = dec_present;
  assign rec_done = dec_present && dec_rsp_word[RSP_DONE_BIT];
  assign rec_addr = dec_req_word[REQ_ADDR_LSB+:CW_ADDR_W];
  assign rec_size = dec_req_word[REQ_SIZE_LSB+:CW_SIZE_W];
  assign rec_write = dec_req_word[REQ_WRITE_BIT];
  assign rec_wdata = dec_wdata_word;
  assign rec_priv = dec_req_word[REQ_PRIV_BIT];
  assign rec_rdata = dec_rdata_word;
  assign rec_err = dec_rsp_word[RSP_ERR_BIT];
  assign rec_tag = dec_req_word[REQ_TAG_LSB+:TAG_W];

  // check flags
  assign rec_single[CW_REC_REQ] = dec_req_single;
  assign rec_single[CW_REC_WDATA] = dec_present && dec_wdata_single;
  assign rec_single[CW_REC_RDATA] = dec_present && dec_rdata_single;
  assign rec_single[CW_REC_RSP] = dec_present && dec_rsp_single;
  assign rec_double[CW_REC_REQ] = dec_req_double;
  assign rec_double[CW_REC_WDATA] = dec_present && dec_wdata_double;
  assign rec_double[CW_REC_RDATA] = dec_present && dec_rdata_double;
  assign rec_double[CW_REC_RSP] = dec_present && dec_rsp_double;

endmodule
