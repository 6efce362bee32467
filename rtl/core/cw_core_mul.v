module cw_core_mul (
    clk,
    rst_n,
    mul_flush,
    mul_start,
    mul_op,
    mul_word,
    mul_a,
    mul_b,
    mul_done,
    mul_result
);

  `include "cw_params.vh"

  localparam MUL_OP_W = 2;
  localparam [MUL_OP_W-1:0] MUL_OP_MUL = 2'd0;
  localparam [MUL_OP_W-1:0] MUL_OP_MULH = 2'd1;
  localparam [MUL_OP_W-1:0] MUL_OP_MULHSU = 2'd2;

  localparam SLICE_W = 16;
  localparam SLICES = 4;
  localparam PP_W = 2 * SLICE_W;
  localparam PP_COUNT = SLICES * SLICES;
  localparam PRODUCT_W = 2 * CW_XLEN;

  // the two sign corrections each need +1 at bit 64, and their sum rides in the bit-64
  // partial product, which has room because a 16x16 product stays below 2^32 - 2^17
  localparam [PP_W-1:0] CORRECTION_ONES = 2;
  localparam CORRECTION_SLICE = 2;

  input wire clk;
  input wire rst_n;

  input wire mul_flush;
  input wire mul_start;
  input wire [MUL_OP_W-1:0] mul_op;
  input wire mul_word;
  input wire [CW_XLEN-1:0] mul_a;
  input wire [CW_XLEN-1:0] mul_b;

  output reg mul_done;
  output reg [CW_XLEN-1:0] mul_result;

  function [2*PRODUCT_W-1:0] csa;
    input [PRODUCT_W-1:0] x;
    input [PRODUCT_W-1:0] y;
    input [PRODUCT_W-1:0] z;
    reg [PRODUCT_W-2:0] majority;
    begin
      majority = (x[PRODUCT_W-2:0] & y[PRODUCT_W-2:0]) | (x[PRODUCT_W-2:0] & z[PRODUCT_W-2:0]) |
          (y[PRODUCT_W-2:0] & z[PRODUCT_W-2:0]);
      csa = {majority, 1'b0, x ^ y ^ z};
    end
  endfunction

  genvar i;
  genvar j;

  // stage 1: operands and sign flags
  reg mul_valid_s1;
  reg [CW_XLEN-1:0] mul_a_s1;
  reg [CW_XLEN-1:0] mul_b_s1;
  reg mul_a_neg_s1;
  reg mul_b_neg_s1;
  reg mul_high_s1;
  reg mul_word_s1;

  wire mul_a_signed = (mul_op == MUL_OP_MULH) || (mul_op == MUL_OP_MULHSU);
  wire mul_b_signed = (mul_op == MUL_OP_MULH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1 <= 1'b0;
    end else begin
      mul_valid_s1 <= mul_start && !mul_flush;
    end
  end

  always @(posedge clk) begin
    if (mul_start) begin
      mul_a_s1 <= mul_a;
      mul_b_s1 <= mul_b;
      mul_a_neg_s1 <= mul_a_signed && mul_a[CW_XLEN-1];
      mul_b_neg_s1 <= mul_b_signed && mul_b[CW_XLEN-1];
      mul_high_s1 <= (mul_op != MUL_OP_MUL);
      mul_word_s1 <= mul_word && (mul_op == MUL_OP_MUL);
    end
  end

  // stage 2: 16x16 partial products
  wire [PP_COUNT*PP_W-1:0] mul_pp_s1;

  generate
    for (i = 0; i < SLICES; i = i + 1) begin : g_pp_a
      for (j = 0; j < SLICES; j = j + 1) begin : g_pp_b
        wire [PP_W-1:0] mul_a_slice = {{SLICE_W{1'b0}}, mul_a_s1[i*SLICE_W+:SLICE_W]};
        wire [PP_W-1:0] mul_b_slice = {{SLICE_W{1'b0}}, mul_b_s1[j*SLICE_W+:SLICE_W]};
        if (i == CORRECTION_SLICE && j == CORRECTION_SLICE) begin : g_ones
          assign mul_pp_s1[(i*SLICES+j)*PP_W+:PP_W] = mul_a_slice * mul_b_slice + CORRECTION_ONES;
        end else begin : g_plain
          assign mul_pp_s1[(i*SLICES+j)*PP_W+:PP_W] = mul_a_slice * mul_b_slice;
        end
      end
    end
  endgenerate

  // a negative operand x stands for x - 2^64, which takes 2^64 times the other operand off the
  // unsigned product, so the subtrahend enters as its inverse plus one (all ones if none)
  wire [CW_XLEN-1:0] mul_corr_a_s1 = mul_a_neg_s1 ? ~mul_b_s1 : {CW_XLEN{1'b1}};
  wire [CW_XLEN-1:0] mul_corr_b_s1 = mul_b_neg_s1 ? ~mul_a_s1 : {CW_XLEN{1'b1}};

  // rows of non-overlapping partial products
  wire [PP_W-1:0] mul_pp00 = mul_pp_s1[0*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp01 = mul_pp_s1[1*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp02 = mul_pp_s1[2*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp03 = mul_pp_s1[3*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp10 = mul_pp_s1[4*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp11 = mul_pp_s1[5*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp12 = mul_pp_s1[6*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp13 = mul_pp_s1[7*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp20 = mul_pp_s1[8*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp21 = mul_pp_s1[9*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp22 = mul_pp_s1[10*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp23 = mul_pp_s1[11*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp30 = mul_pp_s1[12*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp31 = mul_pp_s1[13*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp32 = mul_pp_s1[14*PP_W+:PP_W];
  wire [PP_W-1:0] mul_pp33 = mul_pp_s1[15*PP_W+:PP_W];

  wire [SLICE_W-1:0] mul_pad_slice = {SLICE_W{1'b0}};
  wire [PP_W-1:0] mul_pad_pp = {PP_W{1'b0}};
  wire [CW_XLEN-1:0] mul_pad_word = {CW_XLEN{1'b0}};

  wire [PRODUCT_W-1:0] mul_row_even0 = {mul_pp33, mul_pp22, mul_pp11, mul_pp00};
  wire [PRODUCT_W-1:0] mul_row_even1 = {mul_pad_pp, mul_pp13, mul_pp02, mul_pad_pp};
  wire [PRODUCT_W-1:0] mul_row_even2 = {mul_pad_pp, mul_pp31, mul_pp20, mul_pad_pp};
  wire [PRODUCT_W-1:0] mul_row_odd0 = {mul_pad_slice, mul_pp23, mul_pp03, mul_pp01, mul_pad_slice};
  wire [PRODUCT_W-1:0] mul_row_odd1 = {mul_pad_slice, mul_pp32, mul_pp12, mul_pp10, mul_pad_slice};
  wire [PRODUCT_W-1:0] mul_row_odd2 = {
    mul_pad_slice, mul_pad_pp, mul_pp21, mul_pad_pp, mul_pad_slice
  };
  wire [PRODUCT_W-1:0] mul_row_odd3 = {
    mul_pad_slice, mul_pad_pp, mul_pp30, mul_pad_pp, mul_pad_slice
  };
  wire [PRODUCT_W-1:0] mul_row_corr_a = {mul_corr_a_s1, mul_pad_word};
  wire [PRODUCT_W-1:0] mul_row_corr_b = {mul_corr_b_s1, mul_pad_word};

  // carry-save tree, nine rows to two
  wire [2*PRODUCT_W-1:0] mul_level1a = csa(mul_row_even0, mul_row_even1, mul_row_even2);
  wire [2*PRODUCT_W-1:0] mul_level1b = csa(mul_row_odd0, mul_row_odd1, mul_row_odd2);
  wire [2*PRODUCT_W-1:0] mul_level1c = csa(mul_row_odd3, mul_row_corr_a, mul_row_corr_b);

  wire [2*PRODUCT_W-1:0] mul_level2a = csa(
      mul_level1a[0+:PRODUCT_W], mul_level1a[PRODUCT_W+:PRODUCT_W], mul_level1b[0+:PRODUCT_W]
  );
  wire [2*PRODUCT_W-1:0] mul_level2b = csa(
      mul_level1b[PRODUCT_W+:PRODUCT_W],
      mul_level1c[0+:PRODUCT_W],
      mul_level1c[PRODUCT_W+:PRODUCT_W]
  );

  wire [2*PRODUCT_W-1:0] mul_level3 = csa(
      mul_level2a[0+:PRODUCT_W], mul_level2a[PRODUCT_W+:PRODUCT_W], mul_level2b[0+:PRODUCT_W]
  );

  wire [2*PRODUCT_W-1:0] mul_level4 = csa(
      mul_level3[0+:PRODUCT_W], mul_level3[PRODUCT_W+:PRODUCT_W], mul_level2b[PRODUCT_W+:PRODUCT_W]
  );

  reg mul_valid_s2;
  reg [PRODUCT_W-1:0] mul_sum_s2;
  reg [PRODUCT_W-1:0] mul_carry_s2;
  reg mul_high_s2;
  reg mul_word_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s2 <= 1'b0;
    end else begin
      mul_valid_s2 <= mul_valid_s1 && !mul_flush;
    end
  end

  always @(posedge clk) begin
    if (mul_valid_s1) begin
      mul_sum_s2   <= mul_level4[0+:PRODUCT_W];
      mul_carry_s2 <= mul_level4[PRODUCT_W+:PRODUCT_W];
      mul_high_s2  <= mul_high_s1;
      mul_word_s2  <= mul_word_s1;
    end
  end

  // stage 3: carry-propagate add and result select
  wire [PRODUCT_W-1:0] mul_product_s2 = mul_sum_s2 + mul_carry_s2;
  reg  [  CW_XLEN-1:0] mul_select_s2;

  always @(*) begin
    if (mul_high_s2) begin
      mul_select_s2 = mul_product_s2[CW_XLEN+:CW_XLEN];
    end else if (mul_word_s2) begin
      mul_select_s2 = {
        {(CW_XLEN - CW_WORD_W) {mul_product_s2[CW_WORD_W-1]}}, mul_product_s2[0+:CW_WORD_W]
      };
    end else begin
      mul_select_s2 = mul_product_s2[0+:CW_XLEN];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_done   <= 1'b0;
      mul_result <= {CW_XLEN{1'b0}};
    end else begin
      mul_done   <= mul_valid_s2 && !mul_flush;
      mul_result <= (mul_valid_s2 && !mul_flush) ? mul_select_s2 : {CW_XLEN{1'b0}};
    end
  end

endmodule
