module cw_clk_gate (
    clk,
    rst_n,
    gate_enable,
    gate_clk
);

  input wire clk;
  input wire rst_n;
  input wire gate_enable;
  output wire gate_clk;

  // The enable is taken on the falling edge, so it changes only while clk is low and the gated
  // clock cannot glitch. It must therefore settle within the first half of the cycle.
  reg enable_q;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= gate_enable;
    end
  end

  assign gate_clk = clk & enable_q;

endmodule
