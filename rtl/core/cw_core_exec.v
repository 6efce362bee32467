module cw_core_exec (
    clk,
    rst_n,
    cfg_split,
    cfg_half,
    de_pc,
    de_pc_next,
    de_rs1,
    de_rs2,
    de_rs1_val,
    de_rs2_val,
    de_imm,
    de_alu_op,
    de_alu_word,
    de_opa_pc,
    de_opa_zero,
    de_opb_imm,
    de_branch,
    de_funct3,
    de_jal,
    de_jalr,
    de_load,
    de_store,
    de_mem_size,
    de_amo,
    de_lr,
    de_sc,
    em_fwd_valid,
    em_fwd_rd,
    em_fwd_value,
    mw_fwd_valid,
    mw_fwd_rd,
    mw_fwd_value,
    ex_rs1,
    ex_rs2,
    ex_alu_result,
    ex_agen,
    ex_taken,
    ex_target,
    ex_next_pc,
    ex_tcm,
    ex_dev,
    ex_misaligned,
    ex_access_fault
);

  `include "cw_params.vh"
  `include "cw_core_defs.vh"

  localparam TCM_PAGE_LSB = 17;
  localparam [CW_XLEN-1:TCM_PAGE_LSB] TCM_PAGE = {
    {(CW_XLEN - CW_ADDR_W) {1'b0}}, CW_ITCM_BASE[CW_ADDR_W-1:TCM_PAGE_LSB]
  };

  input wire clk;
  input wire rst_n;

  // split mode: the core owns one half of each tcm
  input wire cfg_split;
  input wire cfg_half;

  input wire [CW_XLEN-1:0] de_pc;
  input wire [CW_XLEN-1:0] de_pc_next;
  input wire [CW_REG_IDX_W-1:0] de_rs1;
  input wire [CW_REG_IDX_W-1:0] de_rs2;
  input wire [CW_XLEN-1:0] de_rs1_val;
  input wire [CW_XLEN-1:0] de_rs2_val;
  input wire [CW_XLEN-1:0] de_imm;
  input wire [CW_ALU_OP_W-1:0] de_alu_op;
  input wire de_alu_word;
  input wire de_opa_pc;
  input wire de_opa_zero;
  input wire de_opb_imm;
  input wire de_branch;
  input wire [CW_FUNCT3_W-1:0] de_funct3;
  input wire de_jal;
  input wire de_jalr;
  input wire de_load;
  input wire de_store;
  input wire [CW_SIZE_W-1:0] de_mem_size;
  input wire de_amo;
  input wire de_lr;
  input wire de_sc;
  input wire em_fwd_valid;
  input wire [CW_REG_IDX_W-1:0] em_fwd_rd;
  input wire [CW_XLEN-1:0] em_fwd_value;
  input wire mw_fwd_valid;
  input wire [CW_REG_IDX_W-1:0] mw_fwd_rd;
  input wire [CW_XLEN-1:0] mw_fwd_value;

  output reg [CW_XLEN-1:0] ex_rs1;
  output reg [CW_XLEN-1:0] ex_rs2;
  output wire [CW_XLEN-1:0] ex_alu_result;
  output wire [CW_XLEN-1:0] ex_agen;
  output wire ex_taken;
  output wire [CW_XLEN-1:0] ex_target;
  output wire [CW_XLEN-1:0] ex_next_pc;
  output wire ex_tcm;
  output wire ex_dev;
  output reg ex_misaligned;
  output wire ex_access_fault;

  // MODE.SPLIT changes only in boot hold, a cycle or more before the core can run, so the access
  // check reads a copy taken one cycle late. The register block's flop then reaches only this
  // flop instead of the data request.
  reg split_q;
  reg half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= 1'b0;
      half_q  <= 1'b0;
    end else begin
      split_q <= cfg_split;
      half_q  <= cfg_half;
    end
  end

  // bypass, youngest producer first
  always @(*) begin
    if (de_rs1 != 5'd0 && em_fwd_valid && em_fwd_rd == de_rs1) begin
      ex_rs1 = em_fwd_value;
    end else if (de_rs1 != 5'd0 && mw_fwd_valid && mw_fwd_rd == de_rs1) begin
      ex_rs1 = mw_fwd_value;
    end else begin
      ex_rs1 = de_rs1_val;
    end
    if (de_rs2 != 5'd0 && em_fwd_valid && em_fwd_rd == de_rs2) begin
      ex_rs2 = em_fwd_value;
    end else if (de_rs2 != 5'd0 && mw_fwd_valid && mw_fwd_rd == de_rs2) begin
      ex_rs2 = mw_fwd_value;
    end else begin
      ex_rs2 = de_rs2_val;
    end
  end

  // alu
  wire [CW_XLEN-1:0] operand_a = de_opa_zero ? {CW_XLEN{1'b0}} : (de_opa_pc ? de_pc : ex_rs1);
  wire [CW_XLEN-1:0] operand_b = de_opb_imm ? de_imm : ex_rs2;

  cw_core_alu u_alu (
      .alu_op    (de_alu_op),
      .alu_word  (de_alu_word),
      .alu_a     (operand_a),
      .alu_b     (operand_b),
      .alu_result(ex_alu_result)
  );

  // branch and jump resolution
  wire equal = (ex_rs1 == ex_rs2);
  wire less_signed = $signed(ex_rs1) < $signed(ex_rs2);
  wire less_unsigned = ex_rs1 < ex_rs2;
  reg  condition;

  always @(*) begin
    case (de_funct3)
      CW_BR_EQ:  condition = equal;
      CW_BR_NE:  condition = !equal;
      CW_BR_LT:  condition = less_signed;
      CW_BR_GE:  condition = !less_signed;
      CW_BR_LTU: condition = less_unsigned;
      CW_BR_GEU: condition = !less_unsigned;
      default:   condition = 1'b0;
    endcase
  end

  assign ex_agen = ex_rs1 + de_imm;
  wire [CW_XLEN-1:0] pc_target = de_pc + de_imm;
  assign ex_taken   = de_jal || de_jalr || (de_branch && condition);
  assign ex_target  = de_jalr ? {ex_agen[CW_XLEN-1:1], 1'b0} : pc_target;
  assign ex_next_pc = ex_taken ? ex_target : de_pc_next;

  // alignment and region of data accesses
  wire memory_op = de_load || de_store || de_amo || de_lr || de_sc;

  always @(*) begin
    case (de_mem_size)
      CW_SIZE_H: ex_misaligned = ex_agen[0];
      CW_SIZE_W32: ex_misaligned = |ex_agen[1:0];
      CW_SIZE_D: ex_misaligned = |ex_agen[2:0];
      default: ex_misaligned = 1'b0;
    endcase
    ex_misaligned = ex_misaligned && memory_op;
  end

  // The region compares run beside the address adder instead of after it. A sum equals a
  // constant exactly when every bit of a ^ b ^ k equals the carry that the constant needs from
  // the bit below, so only the lowest bit of each compare waits for a carry, which is the
  // carry out of the low bits (b > ~a).
  wire [CW_XLEN-1:TCM_PAGE_LSB] agen_half = ex_rs1[CW_XLEN-1:TCM_PAGE_LSB] ^
      de_imm[CW_XLEN-1:TCM_PAGE_LSB];
  wire [CW_XLEN-2:TCM_PAGE_LSB] agen_both = ex_rs1[CW_XLEN-2:TCM_PAGE_LSB] &
      de_imm[CW_XLEN-2:TCM_PAGE_LSB];
  wire [CW_XLEN-1:TCM_PAGE_LSB] page_match = agen_half ^ TCM_PAGE;
  wire [CW_XLEN-1:TCM_PAGE_LSB+1] page_carry = agen_both |
      (agen_half[CW_XLEN-2:TCM_PAGE_LSB] & ~TCM_PAGE[CW_XLEN-2:TCM_PAGE_LSB]);
  wire page_carry_low = de_imm[TCM_PAGE_LSB-1:0] > ~ex_rs1[TCM_PAGE_LSB-1:0];
  wire [CW_XLEN-1:CW_ADDR_W+1] zero_carry = agen_both[CW_XLEN-2:CW_ADDR_W] |
      agen_half[CW_XLEN-2:CW_ADDR_W];
  wire zero_carry_low = de_imm[CW_ADDR_W-1:0] > ~ex_rs1[CW_ADDR_W-1:0];

  wire high_address = (agen_half[CW_ADDR_W] != zero_carry_low) ||
      (agen_half[CW_XLEN-1:CW_ADDR_W+1] != zero_carry);
  assign ex_tcm = (page_match[TCM_PAGE_LSB] == page_carry_low) &&
      (page_match[CW_XLEN-1:TCM_PAGE_LSB+1] == page_carry);
  wire itcm = ex_tcm && !ex_agen[CW_TCM_OFFSET_W];
  assign ex_dev = !ex_tcm && !high_address;
  wire writes = de_store || de_amo || de_sc;
  wire atomic = de_amo || de_lr || de_sc;
  // the other core's half of a tcm is never accessed, so a store there faults before it is sent
  wire other_half = split_q && ex_tcm && (ex_agen[CW_TCM_OFFSET_W-1] != half_q);
  assign ex_access_fault = memory_op &&
      (high_address || (writes && itcm) || (atomic && ex_dev) || other_half);

endmodule
