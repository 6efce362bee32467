module cw_tcm_bank #(
    parameter TCM_ID  = 0,
    parameter BANK_ID = 0
) (
    clk,
    bank_sel,
    bank_rows,
    bank_unwind_data,
    bank_merge_data,
    bank_merge_flip,
    bank_rdata
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  localparam [0:0] TCM_SEL = TCM_ID;
  localparam [CW_TCM_BANK_SEL_W-1:0] BANK_SEL = BANK_ID;

  input wire clk;
  input wire [CW_TCM_ACCS-1:0] bank_sel;
  input wire [CW_TCM_ACCS*CW_TCM_ROW_W-1:0] bank_rows;
  input wire [CW_TCM_DATA_W-1:0] bank_unwind_data;
  input wire [CW_TCM_DATA_W-1:0] bank_merge_data;
  input wire [CW_TCM_DATA_W-1:0] bank_merge_flip;
  output wire [CW_TCM_CODE_W-1:0] bank_rdata;

  reg [CW_TCM_ROW_W-1:0] bank_row;
  wire bank_en;
  wire bank_we;
  wire [CW_TCM_DATA_W-1:0] bank_wdata;
  wire [CW_TCM_DATA_W-1:0] bank_flip;
  wire [CW_TCM_CHECK_W-1:0] bank_check;

  // row select
  integer access;
  always @(*) begin
    bank_row = {CW_TCM_ROW_W{1'b0}};
    for (access = 0; access < CW_TCM_ACCS; access = access + 1) begin
      bank_row = bank_row |
          ({CW_TCM_ROW_W{bank_sel[access]}} & bank_rows[access*CW_TCM_ROW_W+:CW_TCM_ROW_W]);
    end
  end

  assign bank_en = |bank_sel;
  assign bank_we = bank_sel[CW_TCM_ACC_INIT] | bank_sel[CW_TCM_ACC_UNWIND] |
      bank_sel[CW_TCM_ACC_MERGE];

  // write data, zero for the initialization sweep
  assign bank_wdata = ({CW_TCM_DATA_W{bank_sel[CW_TCM_ACC_UNWIND]}} & bank_unwind_data)
      | ({CW_TCM_DATA_W{bank_sel[CW_TCM_ACC_MERGE]}} & bank_merge_data);
  assign bank_flip = {CW_TCM_DATA_W{bank_sel[CW_TCM_ACC_MERGE]}} & bank_merge_flip;

  cw_secded_enc #(
      .ADDR_W(CW_TCM_FOLD_W)
  ) u_enc (
      .enc_data (bank_wdata),
      .enc_addr ({TCM_SEL, BANK_SEL, bank_row}),
      .enc_check(bank_check)
  );

  // injected errors are flipped after encoding
  cw_ram_sp #(
      .DEPTH(CW_TCM_BANK_DEPTH),
      .WIDTH(CW_TCM_CODE_W)
  ) u_ram (
      .clk(clk),
      .ram_en(bank_en),
      .ram_we(bank_we),
      .ram_addr(bank_row),
      .ram_wdata({bank_check, bank_wdata ^ bank_flip}),
      .ram_rdata(bank_rdata)
  );

endmodule
