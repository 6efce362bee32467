module cw_skew_bank (
    clk,
    rst_n,
    cfg_triple,
    skew_main_in,
    skew_main_out,
    skew_check_out,
    skew_check_rst_n,
    skew_check_in,
    skew_main_out_d2,
    skew_third_rst_n,
    skew_third_in,
    skew_check_out_d2,
    skew_main_out_d4
);

  `include "cw_params.vh"

  // widths of the default build's core input and compared output buses
  parameter IN_W = 617;
  parameter OUT_W = 675;
  parameter TRIPLE = 1;

  // the third core runs four cycles behind the main core
  localparam THIRD_SKEW = 2 * CW_SKEW_CYCLES;

  input wire clk;
  input wire rst_n;
  input wire cfg_triple;

  // main core inputs and outputs, checker outputs
  input wire [IN_W-1:0] skew_main_in;
  input wire [OUT_W-1:0] skew_main_out;
  input wire [OUT_W-1:0] skew_check_out;

  // checker reset and inputs, main outputs as compared
  output wire skew_check_rst_n;
  output wire [IN_W-1:0] skew_check_in;
  output wire [OUT_W-1:0] skew_main_out_d2;

  // third core reset and inputs, vote copies
  output wire skew_third_rst_n;
  output wire [IN_W-1:0] skew_third_in;
  output wire [OUT_W-1:0] skew_check_out_d2;
  output wire [OUT_W-1:0] skew_main_out_d4;

  // the checker leaves reset two cycles after the main core, as every other input
  cw_skew #(
      .WIDTH(1)
  ) u_check_rst (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew_in (1'b1),
      .skew_out(skew_check_rst_n)
  );

  // The checker's and the third core's lines take the same inputs, so synthesis would merge
  // their equal stages into one. Each is kept as its own module to keep them apart.
  (* keep_hierarchy *)
  cw_skew #(
      .WIDTH(IN_W)
  ) u_check_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew_in (skew_main_in),
      .skew_out(skew_check_in)
  );

  cw_skew #(
      .WIDTH(OUT_W)
  ) u_main_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew_in (skew_main_out),
      .skew_out(skew_main_out_d2)
  );

  generate
    if (TRIPLE != 0) begin : g_third
      // MODE.TRIPLE reaches cfg_triple only while the functional domain is in reset, so the third
      // core leaves reset four cycles after the main core in triple-core mode and never otherwise
      cw_skew #(
          .WIDTH(1),
          .DEPTH(THIRD_SKEW)
      ) u_third_rst (
          .clk     (clk),
          .rst_n   (rst_n),
          .skew_in (cfg_triple),
          .skew_out(skew_third_rst_n)
      );

      // own delay of the main inputs, sharing no flop with the checker's skew, because a flip in a
      // shared stage would give two cores the same wrong input and outvote a healthy main core
      (* keep_hierarchy *)
      cw_skew #(
          .WIDTH(IN_W),
          .DEPTH(THIRD_SKEW)
      ) u_third_skew (
          .clk     (clk),
          .rst_n   (rst_n),
          .skew_in (skew_main_in),
          .skew_out(skew_third_in)
      );

      // vote copies: the checker outputs delayed two cycles, the main outputs two more after the
      // compare delay
      cw_skew #(
          .WIDTH(OUT_W)
      ) u_check_vote_skew (
          .clk     (clk),
          .rst_n   (rst_n),
          .skew_in (skew_check_out),
          .skew_out(skew_check_out_d2)
      );

      cw_skew #(
          .WIDTH(OUT_W)
      ) u_main_vote_skew (
          .clk     (clk),
          .rst_n   (rst_n),
          .skew_in (skew_main_out_d2),
          .skew_out(skew_main_out_d4)
      );
    end else begin : g_no_third
      wire unused_triple = &{1'b0, cfg_triple, skew_check_out};

      assign skew_third_rst_n = 1'b0;
      assign skew_third_in = {IN_W{1'b0}};
      assign skew_check_out_d2 = {OUT_W{1'b0}};
      assign skew_main_out_d4 = {OUT_W{1'b0}};
    end
  endgenerate

endmodule
