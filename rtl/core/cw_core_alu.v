module cw_core_alu (
    alu_op,
    alu_word,
    alu_a,
    alu_b,
    alu_result
);

  `include "cw_params.vh"
  `include "cw_core_defs.vh"

  localparam SHAMT_W = 6;

  input wire [CW_ALU_OP_W-1:0] alu_op;
  input wire alu_word;
  input wire [CW_XLEN-1:0] alu_a;
  input wire [CW_XLEN-1:0] alu_b;
  output reg [CW_XLEN-1:0] alu_result;

  wire [CW_XLEN-1:0] sum = alu_a + alu_b;
  wire [CW_XLEN-1:0] difference = alu_a - alu_b;
  wire less_signed = $signed(alu_a) < $signed(alu_b);
  wire less_unsigned = alu_a < alu_b;

  // word shifts use the low operand half and a five-bit amount
  wire [SHAMT_W-1:0] shamt = alu_word ? {1'b0, alu_b[4:0]} : alu_b[SHAMT_W-1:0];
  wire [CW_XLEN-1:0] shift_in = alu_word ?
      (alu_op == CW_ALU_SRA ? {{CW_WORD_W{alu_a[CW_WORD_W-1]}}, alu_a[CW_WORD_W-1:0]}
                            : {{CW_WORD_W{1'b0}}, alu_a[CW_WORD_W-1:0]}) : alu_a;
  wire [CW_XLEN-1:0] shift_left = alu_a << shamt;
  wire [CW_XLEN-1:0] shift_right = shift_in >> shamt;
  wire [CW_XLEN-1:0] shift_arith = $signed(shift_in) >>> shamt;

  reg [CW_XLEN-1:0] result_full;

  always @(*) begin
    case (alu_op)
      CW_ALU_SUB: result_full = difference;
      CW_ALU_SLL: result_full = shift_left;
      CW_ALU_SLT: result_full = {{CW_XLEN - 1{1'b0}}, less_signed};
      CW_ALU_SLTU: result_full = {{CW_XLEN - 1{1'b0}}, less_unsigned};
      CW_ALU_XOR: result_full = alu_a ^ alu_b;
      CW_ALU_SRL: result_full = shift_right;
      CW_ALU_SRA: result_full = shift_arith;
      CW_ALU_OR: result_full = alu_a | alu_b;
      CW_ALU_AND: result_full = alu_a & alu_b;
      default: result_full = sum;
    endcase
    alu_result = alu_word ? {{CW_WORD_W{result_full[CW_WORD_W-1]}}, result_full[CW_WORD_W-1:0]} :
        result_full;
  end

endmodule
