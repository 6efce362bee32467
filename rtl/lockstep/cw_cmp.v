module cw_cmp (
    clk,
    rst_n,
    cmp_mask,
    cmp_main_fetch,
    cmp_check_fetch,
    cmp_main_data,
    cmp_check_data,
    cmp_main_dev,
    cmp_check_dev,
    cmp_main_retire,
    cmp_check_retire,
    cmp_main_sig,
    cmp_check_sig,
    cmp_main_ckpt,
    cmp_check_ckpt,
    cmp_main_status,
    cmp_check_status,
    cmp_selftest_period,
    cmp_armed,
    cmp_rail_a,
    cmp_rail_b_n,
    cmp_alarm,
    cmp_window_a,
    cmp_window_b,
    cmp_pair_fault,
    cmp_selftest_fault,
    cmp_selftest_busy,
    cmp_selftest_status
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  parameter FETCH_W = 33;
  parameter DATA_W = 104;
  parameter DEV_W = 101;
  parameter RETIRE_W = 302;
  parameter SIG_W = 64;
  parameter CKPT_W = 66;
  parameter STATUS_W = 5;

  // lanes, in self-test order
  localparam LANES = 7;
  localparam LANE_FETCH = 0;
  localparam LANE_DATA = 1;
  localparam LANE_DEV = 2;
  localparam LANE_RETIRE = 3;
  localparam LANE_SIG = 4;
  localparam LANE_CKPT = 5;
  localparam LANE_STATUS = 6;
  localparam SIDES = 2;
  localparam [SIDES-1:0] RAIL_INVERT = 2'b10;

  input wire clk;
  input wire rst_n;
  input wire cmp_mask;

  // main outputs after the skew, checker outputs as driven
  input wire [FETCH_W-1:0] cmp_main_fetch;
  input wire [FETCH_W-1:0] cmp_check_fetch;
  input wire [DATA_W-1:0] cmp_main_data;
  input wire [DATA_W-1:0] cmp_check_data;
  input wire [DEV_W-1:0] cmp_main_dev;
  input wire [DEV_W-1:0] cmp_check_dev;
  input wire [RETIRE_W-1:0] cmp_main_retire;
  input wire [RETIRE_W-1:0] cmp_check_retire;
  input wire [SIG_W-1:0] cmp_main_sig;
  input wire [SIG_W-1:0] cmp_check_sig;
  input wire [CKPT_W-1:0] cmp_main_ckpt;
  input wire [CKPT_W-1:0] cmp_check_ckpt;
  input wire [STATUS_W-1:0] cmp_main_status;
  input wire [STATUS_W-1:0] cmp_check_status;

  input wire [CW_REG_DATA_W-1:0] cmp_selftest_period;

  // alarm
  output wire cmp_armed;
  output wire cmp_rail_a;
  output wire cmp_rail_b_n;
  output wire cmp_alarm;
  output wire cmp_window_a;
  output wire cmp_window_b;
  output reg cmp_pair_fault;

  // self-test
  output wire cmp_selftest_fault;
  output wire cmp_selftest_busy;
  output wire [CW_REG_DATA_W-1:0] cmp_selftest_status;

  wire [LANES-1:0] cmp_inject_a;
  wire [LANES-1:0] cmp_inject_b;
  wire cmp_round_done;
  wire [SIDES*LANES-1:0] cmp_inject;
  wire [SIDES*LANES-1:0] cmp_lane_q;
  wire [SIDES-1:0] cmp_armed_side;
  wire [SIDES-1:0] cmp_rail_side;

  assign cmp_inject = {cmp_inject_b, cmp_inject_a};

  // comparator A (side 0) and comparator B (side 1), each with its own lanes, arming and rail
  genvar side;
  generate
    for (side = 0; side < SIDES; side = side + 1) begin : g_side
      reg [CW_SKEW_CYCLES-1:0] cmp_fill_q;
      reg cmp_armed_lane_q;
      reg cmp_rail_q;
      wire cmp_rail_d;

      // armed once both cores have filled the skew after reset or a mask
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmp_fill_q <= {CW_SKEW_CYCLES{1'b0}};
          cmp_armed_lane_q <= 1'b0;
        end else begin
          cmp_fill_q <= cmp_mask ? {CW_SKEW_CYCLES{1'b0}} : {cmp_fill_q[CW_SKEW_CYCLES-2:0], 1'b1};
          cmp_armed_lane_q <= cmp_armed_side[side];
        end
      end

      assign cmp_armed_side[side] = cmp_fill_q[CW_SKEW_CYCLES-1] & ~cmp_mask;

      cw_cmp_lane #(
          .WIDTH(FETCH_W)
      ) u_lane_fetch (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_fetch),
          .lane_check     (cmp_check_fetch),
          .lane_inject    (cmp_inject[side*LANES+LANE_FETCH]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_FETCH])
      );

      cw_cmp_lane #(
          .WIDTH(DATA_W)
      ) u_lane_data (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_data),
          .lane_check     (cmp_check_data),
          .lane_inject    (cmp_inject[side*LANES+LANE_DATA]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_DATA])
      );

      cw_cmp_lane #(
          .WIDTH(DEV_W)
      ) u_lane_dev (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_dev),
          .lane_check     (cmp_check_dev),
          .lane_inject    (cmp_inject[side*LANES+LANE_DEV]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_DEV])
      );

      cw_cmp_lane #(
          .WIDTH(RETIRE_W)
      ) u_lane_retire (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_retire),
          .lane_check     (cmp_check_retire),
          .lane_inject    (cmp_inject[side*LANES+LANE_RETIRE]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_RETIRE])
      );

      cw_cmp_lane #(
          .WIDTH(SIG_W)
      ) u_lane_sig (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_sig),
          .lane_check     (cmp_check_sig),
          .lane_inject    (cmp_inject[side*LANES+LANE_SIG]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_SIG])
      );

      cw_cmp_lane #(
          .WIDTH(CKPT_W)
      ) u_lane_ckpt (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_ckpt),
          .lane_check     (cmp_check_ckpt),
          .lane_inject    (cmp_inject[side*LANES+LANE_CKPT]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_CKPT])
      );

      cw_cmp_lane #(
          .WIDTH(STATUS_W)
      ) u_lane_status (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_main      (cmp_main_status),
          .lane_check     (cmp_check_status),
          .lane_inject    (cmp_inject[side*LANES+LANE_STATUS]),
          .lane_advance   (cmp_round_done),
          .lane_mismatch_q(cmp_lane_q[side*LANES+LANE_STATUS])
      );

      // rail of this comparator, cleared while the mask is high
      // B keeps the inverted value in its flop, so a fault common to both flops shows as an
      // invalid pair
      assign cmp_rail_d = cmp_armed_lane_q & ~cmp_mask & (|cmp_lane_q[side*LANES+:LANES]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmp_rail_q <= RAIL_INVERT[side];
        end else begin
          cmp_rail_q <= cmp_rail_d ^ RAIL_INVERT[side];
        end
      end

      assign cmp_rail_side[side] = cmp_rail_q;
    end
  endgenerate

  // dual rail: A drives the true rail, B the inverted one
  assign cmp_rail_a = cmp_rail_side[0];
  assign cmp_rail_b_n = cmp_rail_side[1];
  assign cmp_armed = cmp_armed_side[0];

  // in a self-test step the alarm comes from the comparator not under test
  assign cmp_alarm = cmp_window_a ? ~cmp_rail_b_n :
      (cmp_window_b ? cmp_rail_a : (cmp_rail_a | ~cmp_rail_b_n));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_pair_fault <= 1'b0;
    end else begin
      cmp_pair_fault <= ~cmp_window_a & ~cmp_window_b & (cmp_rail_a == cmp_rail_b_n);
    end
  end

  cw_cmp_selftest #(
      .LANES(LANES)
  ) u_selftest (
      .clk          (clk),
      .rst_n        (rst_n),
      .st_mask      (cmp_mask),
      .st_lane_a    (cmp_lane_q[0+:LANES]),
      .st_lane_b    (cmp_lane_q[LANES+:LANES]),
      .st_rail_a    (cmp_rail_a),
      .st_rail_b_n  (cmp_rail_b_n),
      .st_period    (cmp_selftest_period),
      .st_inject_a  (cmp_inject_a),
      .st_inject_b  (cmp_inject_b),
      .st_round_done(cmp_round_done),
      .st_window_a  (cmp_window_a),
      .st_window_b  (cmp_window_b),
      .st_fault     (cmp_selftest_fault),
      .st_busy      (cmp_selftest_busy),
      .st_status    (cmp_selftest_status)
  );

endmodule
