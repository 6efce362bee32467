module cw_core_leaf_chk (
    clk,
    rst_n,
    mul_flush,
    mul_start,
    mul_done,
    mul_result,
    div_flush,
    div_start,
    div_busy,
    div_done,
    div_result
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MUL_LATENCY = 3;

  input wire clk;
  input wire rst_n;

  input wire mul_flush;
  input wire mul_start;
  input wire mul_done;
  input wire [CW_XLEN-1:0] mul_result;

  input wire div_flush;
  input wire div_start;
  input wire div_busy;
  input wire div_done;
  input wire [CW_XLEN-1:0] div_result;

  // bit n is set once the sample n cycles back lies in the last reset or after it. a $past
  // deeper than one cycle is qualified by its bit, so that a sample from before a one-cycle
  // reset reads as zero, as after a longer reset.
  reg [MUL_LATENCY:1] history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= {{(MUL_LATENCY - 1) {1'b0}}, 1'b1};
    end else begin
      history_q <= {history_q[MUL_LATENCY-1:1], 1'b1};
    end
  end

  // multiplier latency
  a_mul_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mul_start && !mul_flush) ##1 !mul_flush ##1 !mul_flush |=> mul_done);

  a_mul_done_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) mul_done |-> history_q[MUL_LATENCY] && $past(
      mul_start, MUL_LATENCY
  ));

  a_mul_done_flush_1 :
  assert property (@(posedge clk) disable iff (!rst_n) mul_done |-> !$past(mul_flush, 1));

  a_mul_done_flush_2 :
  assert property (@(posedge clk) disable iff (!rst_n) mul_done |-> !(history_q[2] && $past(
      mul_flush, 2
  )));

  a_mul_done_flush_3 :
  assert property (@(posedge clk) disable iff (!rst_n) mul_done |-> !(history_q[MUL_LATENCY] && $past(
      mul_flush, MUL_LATENCY
  )));

  a_mul_result_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mul_done |-> (mul_result == {CW_XLEN{1'b0}}));

  // divider handshake
  a_div_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) div_busy |-> !div_start);

  a_div_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) div_done |-> div_busy);

  a_div_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) div_done |=> !div_done);

  a_div_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (div_start && !div_flush) |=> div_busy);

  a_div_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) div_flush |=> !div_busy);

  a_div_result_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !div_done |-> (div_result == {CW_XLEN{1'b0}}));

endmodule
