module cw_tcm_amo (
    amo_op,
    amo_word,
    amo_half,
    amo_old,
    amo_operand,
    amo_result
);

  `include "cw_params.vh"

  localparam HALF_W = CW_TCM_DATA_W / 2;

  input wire [CW_AMO_OP_W-1:0] amo_op;
  input wire amo_word;
  input wire amo_half;
  input wire [CW_TCM_DATA_W-1:0] amo_old;
  input wire [CW_TCM_DATA_W-1:0] amo_operand;
  output wire [CW_TCM_DATA_W-1:0] amo_result;

  wire amo_signed;
  wire [HALF_W-1:0] amo_old_half;
  wire [CW_TCM_DATA_W-1:0] amo_a;
  wire [CW_TCM_DATA_W-1:0] amo_b;
  wire [CW_TCM_DATA_W-1:0] amo_sum;
  wire amo_less;
  reg [CW_TCM_DATA_W-1:0] amo_value;

  // operands, a 32-bit operation extended to 64 bits
  assign amo_signed = (amo_op == CW_AMO_MIN) | (amo_op == CW_AMO_MAX);
  assign amo_old_half = amo_half ? amo_old[CW_TCM_DATA_W-1:HALF_W] : amo_old[HALF_W-1:0];
  assign amo_a = amo_word ? {{HALF_W{amo_signed & amo_old_half[HALF_W-1]}}, amo_old_half} : amo_old;
  assign amo_b = amo_word ? {{HALF_W{amo_signed & amo_operand[HALF_W-1]}}, amo_operand[HALF_W-1:0]}
      : amo_operand;

  assign amo_sum = amo_a + amo_b;
  assign amo_less = amo_signed ? ($signed(amo_a) < $signed(amo_b)) : (amo_a < amo_b);

  always @(*) begin
    case (amo_op)
      CW_AMO_ADD: amo_value = amo_sum;
      CW_AMO_XOR: amo_value = amo_a ^ amo_b;
      CW_AMO_AND: amo_value = amo_a & amo_b;
      CW_AMO_OR: amo_value = amo_a | amo_b;
      CW_AMO_MIN: amo_value = amo_less ? amo_a : amo_b;
      CW_AMO_MAX: amo_value = amo_less ? amo_b : amo_a;
      CW_AMO_MINU: amo_value = amo_less ? amo_a : amo_b;
      CW_AMO_MAXU: amo_value = amo_less ? amo_b : amo_a;
      default: amo_value = amo_b;
    endcase
  end

  // a 32-bit result replaces its half only
  assign amo_result = !amo_word ? amo_value
      : amo_half ? {amo_value[HALF_W-1:0], amo_old[HALF_W-1:0]}
      : {amo_old[CW_TCM_DATA_W-1:HALF_W], amo_value[HALF_W-1:0]};

endmodule
