module cw_fold_harness (
    fold_data,
    fold_write_addr,
    fold_read_addr,
    fold_single,
    fold_double,
    fold_read_data
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  input wire [CW_TCM_DATA_W-1:0] fold_data;
  input wire [CW_TCM_FOLD_W-1:0] fold_write_addr;
  input wire [CW_TCM_FOLD_W-1:0] fold_read_addr;
  output wire fold_single;
  output wire fold_double;
  output wire [CW_TCM_DATA_W-1:0] fold_read_data;

  wire [CW_TCM_CHECK_W-1:0] fold_check;
  wire [CW_TCM_CHECK_W-1:0] fold_syndrome;

  // written at one address, read back at another
  cw_secded_enc #(
      .ADDR_W(CW_TCM_FOLD_W)
  ) u_enc (
      .enc_data (fold_data),
      .enc_addr (fold_write_addr),
      .enc_check(fold_check)
  );

  cw_secded_dec #(
      .ADDR_W(CW_TCM_FOLD_W)
  ) u_dec (
      .dec_code    ({fold_check, fold_data}),
      .dec_addr    (fold_read_addr),
      .dec_data    (fold_read_data),
      .dec_single  (fold_single),
      .dec_double  (fold_double),
      .dec_syndrome(fold_syndrome)
  );

  wire unused_syndrome = ^fold_syndrome;

endmodule
