module cw_secded_enc #(
    parameter ADDR_W = 15
) (
    enc_data,
    enc_addr,
    enc_check
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  input wire [CW_TCM_DATA_W-1:0] enc_data;
  input wire [ADDR_W-1:0] enc_addr;
  output wire [CW_TCM_CHECK_W-1:0] enc_check;

  genvar row;
  generate
    for (row = 0; row < CW_TCM_CHECK_W; row = row + 1) begin : gen_row
      localparam [CW_TCM_DATA_W-1:0] DATA_MASK = cw_secded_data_row(row);
      localparam [CW_SECDED_MASK_W-1:0] ADDR_MASK = cw_secded_addr_row(row);

      assign enc_check[row] = (^(enc_data & DATA_MASK)) ^ (^(enc_addr & ADDR_MASK[ADDR_W-1:0]));
    end
  endgenerate

endmodule
