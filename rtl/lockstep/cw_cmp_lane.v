module cw_cmp_lane (
    clk,
    rst_n,
    lane_main,
    lane_check,
    lane_inject,
    lane_inject_bit,
    lane_mismatch_q
);

  parameter WIDTH = 1;
  parameter BIT_W = 9;

  localparam SEL_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam integer LAST_BIT = WIDTH - 1;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] lane_main;
  input wire [WIDTH-1:0] lane_check;
  input wire lane_inject;
  // narrow lanes use only the low select bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BIT_W-1:0] lane_inject_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg lane_mismatch_q;

  wire [SEL_W-1:0] lane_flip_sel;
  reg [WIDTH-1:0] lane_flip;
  wire lane_flip_wrap;
  wire lane_mismatch;

  integer bit_index;

  // test-side flip, one bit of the checker copy
  assign lane_flip_sel = lane_inject_bit[SEL_W-1:0];

  always @(*) begin
    lane_flip = {WIDTH{1'b0}};
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (lane_flip_sel == bit_index[SEL_W-1:0]) begin
        lane_flip[bit_index] = lane_inject;
      end
    end
    lane_flip[0] = lane_flip[0] | lane_flip_wrap;
  end

  // a select past the top bit of a narrow lane flips bit 0, so every step fires
  generate
    if (WIDTH < (1 << SEL_W)) begin : g_wrap
      assign lane_flip_wrap = lane_inject & (lane_flip_sel > LAST_BIT[SEL_W-1:0]);
    end else begin : g_full
      assign lane_flip_wrap = 1'b0;
    end
  endgenerate

  assign lane_mismatch = |(lane_main ^ lane_check ^ lane_flip);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mismatch_q <= 1'b0;
    end else begin
      lane_mismatch_q <= lane_mismatch;
    end
  end

endmodule
