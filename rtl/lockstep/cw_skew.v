module cw_skew (
    clk,
    rst_n,
    skew_in,
    skew_out
);

  `include "cw_params.vh"

  parameter WIDTH = 1;
  parameter DEPTH = CW_SKEW_CYCLES;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] skew_in;
  output wire [WIDTH-1:0] skew_out;

  wire [WIDTH-1:0] skew_chain[0:DEPTH];

  assign skew_chain[0] = skew_in;

  // every stage is reset so the checker side starts from the same zeros as the main side
  genvar stage;
  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      reg [WIDTH-1:0] skew_stage_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          skew_stage_q <= {WIDTH{1'b0}};
        end else begin
          skew_stage_q <= skew_chain[stage];
        end
      end

      assign skew_chain[stage+1] = skew_stage_q;
    end
  endgenerate

  assign skew_out = skew_chain[DEPTH];

endmodule
