module cw_tcm_read #(
    parameter TCM_ID = 0
) (
    rd_bank,
    rd_row,
    bank_rdata,
    merge_valid,
    merge_row,
    merge_data,
    rd_data,
    rd_single,
    rd_double
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  localparam [0:0] TCM_SEL = TCM_ID;

  input wire [CW_TCM_BANK_SEL_W-1:0] rd_bank;
  input wire [CW_TCM_ROW_W-1:0] rd_row;
  input wire [CW_TCM_BANKS*CW_TCM_CODE_W-1:0] bank_rdata;
  input wire [CW_TCM_BANKS-1:0] merge_valid;
  input wire [CW_TCM_BANKS*CW_TCM_ROW_W-1:0] merge_row;
  input wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_data;
  output wire [CW_TCM_DATA_W-1:0] rd_data;
  output wire rd_single;
  output wire rd_double;

  wire [CW_TCM_CODE_W-1:0] rd_code;
  wire [CW_TCM_DATA_W-1:0] rd_corrected;
  wire rd_dec_single;
  wire rd_dec_double;
  /* verilator lint_off UNUSEDSIGNAL */
  // the syndrome is not needed past the flags
  wire [CW_TCM_CHECK_W-1:0] rd_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rd_forward;

  assign rd_code = bank_rdata[rd_bank*CW_TCM_CODE_W+:CW_TCM_CODE_W];

  cw_secded_dec #(
      .ADDR_W(CW_TCM_FOLD_W)
  ) u_dec (
      .dec_code(rd_code),
      .dec_addr({TCM_SEL, rd_bank, rd_row}),
      .dec_data(rd_corrected),
      .dec_single(rd_dec_single),
      .dec_double(rd_dec_double),
      .dec_syndrome(rd_syndrome)
  );

  // a merge write to this word in this cycle replaces the stale read
  assign rd_forward = merge_valid[rd_bank] &
      (merge_row[rd_bank*CW_TCM_ROW_W+:CW_TCM_ROW_W] == rd_row);

  assign rd_data = rd_forward ? merge_data[rd_bank*CW_TCM_DATA_W+:CW_TCM_DATA_W] : rd_corrected;
  assign rd_single = rd_dec_single & ~rd_forward;
  assign rd_double = rd_dec_double & ~rd_forward;

endmodule
