module cw_core_div (
    clk,
    rst_n,
    div_flush,
    div_start,
    div_op,
    div_word,
    div_a,
    div_b,
    div_busy,
    div_done,
    div_result
);

  `include "cw_params.vh"

  localparam DIV_OP_W = 2;
  localparam [DIV_OP_W-1:0] DIV_OP_DIV = 2'd0;
  localparam [DIV_OP_W-1:0] DIV_OP_REM = 2'd2;
  localparam [DIV_OP_W-1:0] DIV_OP_REMU = 2'd3;

  localparam COUNT_W = 7;
  localparam [COUNT_W-1:0] ITERATIONS_DOUBLE = 7'd64;
  localparam [COUNT_W-1:0] ITERATIONS_WORD = 7'd32;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] DIV_IDLE = 2'd0;
  localparam [STATE_W-1:0] DIV_RUN = 2'd1;
  localparam [STATE_W-1:0] DIV_FINISH = 2'd2;
  localparam [STATE_W-1:0] DIV_DONE = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire div_flush;
  input wire div_start;
  input wire [DIV_OP_W-1:0] div_op;
  input wire div_word;
  input wire [CW_XLEN-1:0] div_a;
  input wire [CW_XLEN-1:0] div_b;

  output wire div_busy;
  output wire div_done;
  output reg [CW_XLEN-1:0] div_result;

  reg [STATE_W-1:0] div_state;
  reg [COUNT_W-1:0] div_count;
  reg [CW_XLEN-1:0] div_rem;
  reg [CW_XLEN-1:0] div_quo;
  reg [CW_XLEN-1:0] div_divisor;
  reg div_rem_sel;
  reg div_quo_neg;
  reg div_rem_neg;
  reg div_word_q;

  // operand magnitudes
  wire div_signed = (div_op == DIV_OP_DIV) || (div_op == DIV_OP_REM);
  wire div_a_fill = div_signed && div_a[CW_WORD_W-1];
  wire div_b_fill = div_signed && div_b[CW_WORD_W-1];
  wire [CW_XLEN-1:0] div_a_ext;
  wire [CW_XLEN-1:0] div_b_ext;
  wire div_a_neg;
  wire div_b_neg;
  wire div_b_zero;
  wire [CW_XLEN-1:0] div_a_mag;
  wire [CW_XLEN-1:0] div_b_mag;

  assign div_a_ext = div_word ? {{(CW_XLEN - CW_WORD_W) {div_a_fill}}, div_a[0+:CW_WORD_W]} : div_a;
  assign div_b_ext = div_word ? {{(CW_XLEN - CW_WORD_W) {div_b_fill}}, div_b[0+:CW_WORD_W]} : div_b;
  assign div_a_neg = div_signed && div_a_ext[CW_XLEN-1];
  assign div_b_neg = div_signed && div_b_ext[CW_XLEN-1];
  assign div_b_zero = (div_b_ext == {CW_XLEN{1'b0}});
  assign div_a_mag = div_a_neg ? (~div_a_ext + 1'b1) : div_a_ext;
  assign div_b_mag = div_b_neg ? (~div_b_ext + 1'b1) : div_b_ext;

  // one restoring step per cycle
  wire [CW_XLEN:0] div_shifted = {div_rem, div_quo[CW_XLEN-1]};
  wire [CW_XLEN:0] div_diff = div_shifted - {1'b0, div_divisor};
  wire div_fits = !div_diff[CW_XLEN];

  // sign fix and word extension
  wire [CW_XLEN-1:0] div_pick = div_rem_sel ? div_rem : div_quo;
  wire div_negate = div_rem_sel ? div_rem_neg : div_quo_neg;
  wire [CW_XLEN-1:0] div_signed_result = div_negate ? (~div_pick + 1'b1) : div_pick;
  wire [CW_XLEN-1:0] div_final;

  assign div_final = div_word_q ?
      {{(CW_XLEN - CW_WORD_W) {div_signed_result[CW_WORD_W-1]}}, div_signed_result[0+:CW_WORD_W]} :
      div_signed_result;

  wire div_accept = div_start && !div_flush && (div_state == DIV_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_state <= DIV_IDLE;
      div_count <= {COUNT_W{1'b0}};
    end else if (div_flush) begin
      div_state <= DIV_IDLE;
      div_count <= {COUNT_W{1'b0}};
    end else begin
      case (div_state)
        DIV_IDLE: begin
          if (div_start) begin
            div_state <= DIV_RUN;
            div_count <= div_word ? ITERATIONS_WORD : ITERATIONS_DOUBLE;
          end
        end
        DIV_RUN: begin
          div_count <= div_count - 1'b1;
          if (div_count == 1) begin
            div_state <= DIV_FINISH;
          end
        end
        DIV_FINISH: begin
          div_state <= DIV_DONE;
        end
        default: begin
          div_state <= DIV_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (div_accept) begin
      div_rem <= {CW_XLEN{1'b0}};
      div_quo <= div_word ? {div_a_mag[0+:CW_WORD_W], {(CW_XLEN - CW_WORD_W) {1'b0}}} : div_a_mag;
      div_divisor <= div_b_mag;
      div_rem_sel <= (div_op == DIV_OP_REM) || (div_op == DIV_OP_REMU);
      div_quo_neg <= (div_a_neg ^ div_b_neg) && !div_b_zero;
      div_rem_neg <= div_a_neg;
      div_word_q <= div_word;
    end else if (div_state == DIV_RUN) begin
      div_rem <= div_fits ? div_diff[0+:CW_XLEN] : div_shifted[0+:CW_XLEN];
      div_quo <= {div_quo[0+:CW_XLEN-1], div_fits};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_result <= {CW_XLEN{1'b0}};
    end else begin
      div_result <= (div_state == DIV_FINISH && !div_flush) ? div_final : {CW_XLEN{1'b0}};
    end
  end

  assign div_busy = (div_state != DIV_IDLE);
  assign div_done = (div_state == DIV_DONE);

endmodule
