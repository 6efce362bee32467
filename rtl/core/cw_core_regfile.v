module cw_core_regfile (
    clk,
    rst_n,
    rf_rs1_addr,
    rf_rs1_data,
    rf_rs2_addr,
    rf_rs2_data,
    rf_write,
    rf_write_addr,
    rf_write_data,
    rf_restore,
    rf_restore_addr,
    rf_restore_data,
    rf_flat
);

  `include "cw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [CW_REG_IDX_W-1:0] rf_rs1_addr;
  output wire [CW_XLEN-1:0] rf_rs1_data;
  input wire [CW_REG_IDX_W-1:0] rf_rs2_addr;
  output wire [CW_XLEN-1:0] rf_rs2_data;
  input wire rf_write;
  input wire [CW_REG_IDX_W-1:0] rf_write_addr;
  input wire [CW_XLEN-1:0] rf_write_data;
  input wire rf_restore;
  input wire [CW_REG_IDX_W-1:0] rf_restore_addr;
  input wire [CW_XLEN-1:0] rf_restore_data;
  output wire [(CW_REGS-1)*CW_XLEN-1:0] rf_flat;

  reg [CW_XLEN-1:0] rf_gpr[1:CW_REGS-1];
  wire [CW_REGS*CW_XLEN-1:0] read_view;

  genvar i;
  generate
    for (i = 1; i < CW_REGS; i = i + 1) begin : g_gpr
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rf_gpr[i] <= {CW_XLEN{1'b0}};
        end else if (rf_restore && rf_restore_addr == i) begin
          rf_gpr[i] <= rf_restore_data;
        end else if (rf_write && rf_write_addr == i) begin
          rf_gpr[i] <= rf_write_data;
        end
      end
      assign read_view[i*CW_XLEN+:CW_XLEN] = rf_gpr[i];
    end
  endgenerate

  assign read_view[CW_XLEN-1:0] = {CW_XLEN{1'b0}};
  assign rf_flat = read_view[CW_REGS*CW_XLEN-1:CW_XLEN];
  assign rf_rs1_data = read_view[rf_rs1_addr*CW_XLEN+:CW_XLEN];
  assign rf_rs2_data = read_view[rf_rs2_addr*CW_XLEN+:CW_XLEN];

endmodule
