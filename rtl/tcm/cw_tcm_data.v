module cw_tcm_data #(
    parameter TCM_ID = 0
) (
    clk,
    rst_n,
    data_accept,
    data_req_refuse,
    data_req_addr,
    data_req_size,
    data_req_write,
    data_req_amo,
    data_req_wdata,
    bank_rdata,
    merge_valid,
    merge_row,
    merge_data,
    data_rsp_valid,
    data_rsp_rdata,
    data_rsp_err,
    undo_valid,
    undo_addr,
    undo_data,
    data_rmw_s1,
    data_bank_s1,
    data_wr_valid,
    data_wr_addr,
    data_wr_data,
    data_rep_corr,
    data_rep_uncorr,
    data_rep_merge,
    data_rep_addr
);

  `include "cw_params.vh"

  localparam LANE_W = 3;
  localparam BYTE_W = 8;
  localparam BYTES = CW_TCM_DATA_W / BYTE_W;

  input wire clk;
  input wire rst_n;

  // accepted request
  input wire data_accept;
  input wire data_req_refuse;
  input wire [CW_TCM_OFFSET_W-1:0] data_req_addr;
  input wire [CW_SIZE_W-1:0] data_req_size;
  input wire data_req_write;
  input wire [CW_AMO_OP_W-1:0] data_req_amo;
  input wire [CW_TCM_DATA_W-1:0] data_req_wdata;

  // bank read data and merge writes of this cycle
  input wire [CW_TCM_BANKS*CW_TCM_CODE_W-1:0] bank_rdata;
  input wire [CW_TCM_BANKS-1:0] merge_valid;
  input wire [CW_TCM_BANKS*CW_TCM_ROW_W-1:0] merge_row;
  input wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_data;

  // response
  output wire data_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] data_rsp_rdata;
  output wire data_rsp_err;

  // undo tap
  output wire undo_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr;
  output wire [CW_TCM_DATA_W-1:0] undo_data;

  // read-modify-write in flight
  output wire data_rmw_s1;
  output wire [CW_TCM_BANK_SEL_W-1:0] data_bank_s1;
  output wire data_wr_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] data_wr_addr;
  output wire [CW_TCM_DATA_W-1:0] data_wr_data;

  // error report
  output wire data_rep_corr;
  output wire data_rep_uncorr;
  output wire data_rep_merge;
  output wire [CW_TCM_WORD_ADDR_W-1:0] data_rep_addr;

  // read stage
  reg data_valid_s1;
  reg data_refuse_s1;
  reg data_rmw_kind_s1;
  reg data_amo_kind_s1;
  reg [CW_TCM_OFFSET_W-1:0] data_addr_s1;
  reg [CW_SIZE_W-1:0] data_size_s1;
  reg [CW_AMO_OP_W-1:0] data_amo_op_s1;
  reg [CW_TCM_DATA_W-1:0] data_wdata_s1;

  wire data_read_s1;
  wire [CW_TCM_WORD_ADDR_W-1:0] data_word_s1;
  wire [LANE_W-1:0] data_lane_s1;
  wire [CW_TCM_DATA_W-1:0] data_old_s1;
  wire data_single_s1;
  wire data_double_s1;
  reg [BYTES-1:0] data_byte_mask_s1;
  wire [CW_TCM_DATA_W-1:0] data_bit_mask_s1;
  wire [CW_TCM_DATA_W-1:0] data_operand_s1;

  // merge stage
  reg data_rsp_valid_s2;
  reg data_refuse_s2;
  reg data_wr_s2;
  reg data_corr_s2;
  reg data_uncorr_s2;
  reg data_rmw_kind_s2;
  reg data_amo_kind_s2;
  reg [CW_TCM_WORD_ADDR_W-1:0] data_word_s2;
  reg [CW_TCM_DATA_W-1:0] data_old_s2;
  reg [CW_AMO_OP_W-1:0] data_amo_op_s2;
  reg data_amo_word_s2;
  reg data_half_s2;
  reg [CW_TCM_DATA_W-1:0] data_mask_s2;
  reg [CW_TCM_DATA_W-1:0] data_operand_s2;

  wire [CW_TCM_DATA_W-1:0] data_amo_result_s2;

  // request capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_s1  <= 1'b0;
      data_refuse_s1 <= 1'b0;
    end else begin
      data_valid_s1  <= data_accept;
      data_refuse_s1 <= data_accept & data_req_refuse;
    end
  end

  always @(posedge clk) begin
    if (data_accept) begin
      data_rmw_kind_s1 <= data_req_write | (data_req_amo != CW_AMO_NONE);
      data_amo_kind_s1 <= data_req_amo != CW_AMO_NONE;
      data_addr_s1 <= data_req_addr;
      data_size_s1 <= data_req_size;
      data_amo_op_s1 <= data_req_amo;
      data_wdata_s1 <= data_req_wdata;
    end
  end

  // read, correct and forward
  assign data_word_s1 = data_addr_s1[CW_TCM_OFFSET_W-1:LANE_W];
  assign data_lane_s1 = data_addr_s1[LANE_W-1:0];
  assign data_bank_s1 = data_word_s1[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W];
  assign data_read_s1 = data_valid_s1 & ~data_refuse_s1;
  assign data_rmw_s1  = data_read_s1 & data_rmw_kind_s1;

  cw_tcm_read #(
      .TCM_ID(TCM_ID)
  ) u_read (
      .rd_bank(data_bank_s1),
      .rd_row(data_word_s1[CW_TCM_ROW_W-1:0]),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .rd_data(data_old_s1),
      .rd_single(data_single_s1),
      .rd_double(data_double_s1)
  );

  // store lanes
  always @(*) begin
    case (data_size_s1)
      CW_SIZE_B: data_byte_mask_s1 = 8'h01 << data_lane_s1;
      CW_SIZE_H: data_byte_mask_s1 = 8'h03 << data_lane_s1;
      CW_SIZE_W32: data_byte_mask_s1 = 8'h0f << data_lane_s1;
      default: data_byte_mask_s1 = 8'hff;
    endcase
  end

  genvar lane;
  generate
    for (lane = 0; lane < BYTES; lane = lane + 1) begin : gen_lane
      assign data_bit_mask_s1[lane*BYTE_W+:BYTE_W] = {BYTE_W{data_byte_mask_s1[lane]}};
    end
  endgenerate

  assign data_operand_s1 = data_amo_kind_s1 ? data_wdata_s1 :
      data_wdata_s1 << {data_lane_s1, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_rsp_valid_s2 <= 1'b0;
      data_refuse_s2 <= 1'b0;
      data_wr_s2 <= 1'b0;
      data_corr_s2 <= 1'b0;
      data_uncorr_s2 <= 1'b0;
    end else begin
      data_rsp_valid_s2 <= data_valid_s1 & (~data_rmw_kind_s1 | data_amo_kind_s1);
      data_refuse_s2 <= data_refuse_s1;
      data_wr_s2 <= data_rmw_s1 & ~data_double_s1;
      data_corr_s2 <= data_read_s1 & data_single_s1;
      data_uncorr_s2 <= data_read_s1 & data_double_s1;
    end
  end

  always @(posedge clk) begin
    data_rmw_kind_s2 <= data_rmw_kind_s1;
    data_amo_kind_s2 <= data_amo_kind_s1;
    data_word_s2 <= data_word_s1;
    data_old_s2 <= data_old_s1;
    data_amo_op_s2 <= data_amo_op_s1;
    data_amo_word_s2 <= data_size_s1 == CW_SIZE_W32;
    data_half_s2 <= data_lane_s1[LANE_W-1];
    data_mask_s2 <= data_bit_mask_s1;
    data_operand_s2 <= data_operand_s1;
  end

  // merge
  cw_tcm_amo u_amo (
      .amo_op(data_amo_op_s2),
      .amo_word(data_amo_word_s2),
      .amo_half(data_half_s2),
      .amo_old(data_old_s2),
      .amo_operand(data_operand_s2),
      .amo_result(data_amo_result_s2)
  );

  assign data_wr_valid = data_wr_s2;
  assign data_wr_addr = data_word_s2;
  assign data_wr_data = data_amo_kind_s2 ? data_amo_result_s2
      : (data_old_s2 & ~data_mask_s2) | (data_operand_s2 & data_mask_s2);

  // outputs, a refused access answers with an error and whatever data the bank held
  assign data_rsp_valid = data_rsp_valid_s2;
  assign data_rsp_rdata = data_old_s2;
  assign data_rsp_err = data_uncorr_s2 | data_refuse_s2;

  assign undo_valid = data_wr_s2;
  assign undo_addr = data_word_s2;
  assign undo_data = data_old_s2;

  assign data_rep_corr = data_corr_s2;
  assign data_rep_uncorr = data_uncorr_s2;
  assign data_rep_merge = data_rmw_kind_s2;
  assign data_rep_addr = data_word_s2;

endmodule
