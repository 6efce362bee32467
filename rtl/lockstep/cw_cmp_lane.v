module cw_cmp_lane (
    clk,
    rst_n,
    lane_main,
    lane_check,
    lane_inject,
    lane_advance,
    lane_mismatch_q
);

  parameter WIDTH = 1;

  localparam BIT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam integer LAST_BIT = WIDTH - 1;
  localparam [WIDTH-1:0] FLIP_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] lane_main;
  input wire [WIDTH-1:0] lane_check;
  input wire lane_inject;
  input wire lane_advance;
  output reg lane_mismatch_q;

  reg [BIT_W-1:0] lane_bit_q;
  wire [WIDTH-1:0] lane_flip;
  wire lane_mismatch;

  // bit under test, one further after every completed round
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_bit_q <= {BIT_W{1'b0}};
    end else if (lane_advance) begin
      if (lane_bit_q == LAST_BIT[BIT_W-1:0]) begin
        lane_bit_q <= {BIT_W{1'b0}};
      end else begin
        lane_bit_q <= lane_bit_q + 1'b1;
      end
    end
  end

  // test-side flip, one bit of the checker copy
  assign lane_flip = lane_inject ? (FLIP_ONE << lane_bit_q) : {WIDTH{1'b0}};

  assign lane_mismatch = |(lane_main ^ lane_check ^ lane_flip);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mismatch_q <= 1'b0;
    end else begin
      lane_mismatch_q <= lane_mismatch;
    end
  end

endmodule
