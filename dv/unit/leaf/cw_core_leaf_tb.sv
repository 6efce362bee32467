module cw_core_leaf_tb (
    clk,
    rst_n,
    mul_flush,
    mul_start,
    mul_op,
    mul_word,
    mul_a,
    mul_b,
    mul_done,
    mul_result,
    div_flush,
    div_start,
    div_op,
    div_word,
    div_a,
    div_b,
    div_busy,
    div_done,
    div_result,
    pmp_cfg,
    pmp_addr,
    chk_addr,
    chk_size,
    chk_read,
    chk_write,
    chk_exec,
    chk_priv,
    chk_fault,
    rvc_insn_in,
    rvc_insn_out,
    rvc_illegal
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OP_W = 2;
  localparam PMP_CFG_W = 8;
  localparam HALF_W = 16;

  input wire clk;
  input wire rst_n;

  input wire mul_flush;
  input wire mul_start;
  input wire [OP_W-1:0] mul_op;
  input wire mul_word;
  input wire [CW_XLEN-1:0] mul_a;
  input wire [CW_XLEN-1:0] mul_b;
  output wire mul_done;
  output wire [CW_XLEN-1:0] mul_result;

  input wire div_flush;
  input wire div_start;
  input wire [OP_W-1:0] div_op;
  input wire div_word;
  input wire [CW_XLEN-1:0] div_a;
  input wire [CW_XLEN-1:0] div_b;
  output wire div_busy;
  output wire div_done;
  output wire [CW_XLEN-1:0] div_result;

  input wire [CW_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] pmp_addr;
  input wire [CW_XLEN-1:0] chk_addr;
  input wire [CW_SIZE_W-1:0] chk_size;
  input wire chk_read;
  input wire chk_write;
  input wire chk_exec;
  input wire [1:0] chk_priv;
  output wire chk_fault;

  input wire [HALF_W-1:0] rvc_insn_in;
  output wire [CW_INSN_W-1:0] rvc_insn_out;
  output wire rvc_illegal;

  cw_core_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .mul_flush(mul_flush),
      .mul_start(mul_start),
      .mul_op(mul_op),
      .mul_word(mul_word),
      .mul_a(mul_a),
      .mul_b(mul_b),
      .mul_done(mul_done),
      .mul_result(mul_result)
  );

  cw_core_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_flush(div_flush),
      .div_start(div_start),
      .div_op(div_op),
      .div_word(div_word),
      .div_a(div_a),
      .div_b(div_b),
      .div_busy(div_busy),
      .div_done(div_done),
      .div_result(div_result)
  );

  // the core keeps these masks in flops next to pmpaddr
  wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] pmp_mask;

  genvar entry;
  generate
    for (entry = 0; entry < CW_PMP_ENTRIES; entry = entry + 1) begin : g_mask
      wire [CW_PMP_ADDR_W-1:0] bound = pmp_addr[entry*CW_PMP_ADDR_W+:CW_PMP_ADDR_W];
      assign pmp_mask[entry*CW_PMP_ADDR_W+:CW_PMP_ADDR_W] = ~(bound ^ (bound + 1'b1));
    end
  endgenerate

  wire chk_read_fault;
  wire chk_write_fault;
  wire chk_exec_fault;

  cw_core_pmp u_pmp (
      .pmp_cfg        (pmp_cfg),
      .pmp_addr       (pmp_addr),
      .pmp_mask       (pmp_mask),
      .chk_addr       (chk_addr),
      .chk_size       (chk_size),
      .chk_priv       (chk_priv),
      .chk_read_fault (chk_read_fault),
      .chk_write_fault(chk_write_fault),
      .chk_exec_fault (chk_exec_fault)
  );

  // the access kinds combine as in the memory stage
  assign chk_fault = (chk_read && chk_read_fault) || (chk_write && chk_write_fault) ||
      (chk_exec && chk_exec_fault);

  cw_core_rvc u_rvc (
      .rvc_insn_in (rvc_insn_in),
      .rvc_insn_out(rvc_insn_out),
      .rvc_illegal (rvc_illegal)
  );

endmodule

bind cw_core_leaf_tb cw_core_leaf_chk u_leaf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mul_flush(mul_flush),
    .mul_start(mul_start),
    .mul_done(mul_done),
    .mul_result(mul_result),
    .div_flush(div_flush),
    .div_start(div_start),
    .div_busy(div_busy),
    .div_done(div_done),
    .div_result(div_result)
);
