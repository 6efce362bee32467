module cw_secded_dec #(
    parameter ADDR_W = 15
) (
    dec_code,
    dec_addr,
    dec_data,
    dec_single,
    dec_double,
    dec_syndrome
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  input wire [CW_TCM_CODE_W-1:0] dec_code;
  input wire [ADDR_W-1:0] dec_addr;
  output wire [CW_TCM_DATA_W-1:0] dec_data;
  output wire dec_single;
  output wire dec_double;
  output wire [CW_TCM_CHECK_W-1:0] dec_syndrome;

  wire [CW_TCM_DATA_W-1:0] dec_raw_data;
  wire [CW_TCM_CHECK_W-1:0] dec_raw_check;
  wire [CW_TCM_CHECK_W*CW_TCM_DATA_W-1:0] dec_match;
  reg [CW_TCM_DATA_W-1:0] dec_flip;
  wire [CW_TCM_CHECK_W-1:0] dec_check_hit;
  wire dec_data_hit;

  assign dec_raw_data  = dec_code[CW_TCM_DATA_W-1:0];
  assign dec_raw_check = dec_code[CW_TCM_CODE_W-1:CW_TCM_DATA_W];

  genvar row;
  generate
    for (row = 0; row < CW_TCM_CHECK_W; row = row + 1) begin : gen_row
      localparam [CW_TCM_DATA_W-1:0] DATA_MASK = cw_secded_data_row(row);
      localparam [CW_SECDED_MASK_W-1:0] ADDR_MASK = cw_secded_addr_row(row);

      assign dec_syndrome[row] = dec_raw_check[row]
          ^ (^(dec_raw_data & DATA_MASK))
          ^ (^(dec_addr & ADDR_MASK[ADDR_W-1:0]));
      assign dec_check_hit[row] = dec_syndrome == (1 << row);

      // bit i of this slice is set where column i agrees with the syndrome in this row
      assign dec_match[row*CW_TCM_DATA_W+:CW_TCM_DATA_W] = dec_syndrome[row] ? DATA_MASK :
          ~DATA_MASK;
    end
  endgenerate

  // data bit to correct
  integer match_row;
  always @(*) begin
    dec_flip = {CW_TCM_DATA_W{1'b1}};
    for (match_row = 0; match_row < CW_TCM_CHECK_W; match_row = match_row + 1) begin
      dec_flip = dec_flip & dec_match[match_row*CW_TCM_DATA_W+:CW_TCM_DATA_W];
    end
  end

  // single and double flags
  assign dec_data_hit = |dec_flip;
  assign dec_single = dec_data_hit | (|dec_check_hit);
  assign dec_double = (|dec_syndrome) & ~dec_single;

  assign dec_data = dec_raw_data ^ dec_flip;

endmodule
