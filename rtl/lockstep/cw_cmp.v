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
    cmp_triple,
    cmp_third_mask,
    cmp_third_out,
    cmp_check_out_d2,
    cmp_main_out_d4,
    cmp_selftest_period,
    cmp_armed,
    cmp_rail_a,
    cmp_rail_b_n,
    cmp_alarm,
    cmp_window_a,
    cmp_window_b,
    cmp_pair_fault,
    cmp_third_alarm,
    cmp_vote_main,
    cmp_vote_check,
    cmp_vote_split,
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
  parameter TRIPLE = 1;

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

  // compare sets: main against checker, and with triple-core mode the third core against the
  // checker delayed two cycles and against the main core delayed four
  localparam SETS = (TRIPLE != 0) ? 3 : 1;
  localparam SIDE_LANES = SETS * LANES;
  localparam OUT_W = FETCH_W + DATA_W + DEV_W + RETIRE_W + SIG_W + CKPT_W + STATUS_W;
  localparam VOTE_FILL = 2 * CW_SKEW_CYCLES;

  // vote results, one flop each per comparator
  localparam VOTE_W = 4;
  localparam VOTE_THIRD = 0;
  localparam VOTE_MAIN = 1;
  localparam VOTE_CHECK = 2;
  localparam VOTE_SPLIT = 3;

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

  // vote compares, lanes packed from fetch down to status
  input wire cmp_triple;
  input wire cmp_third_mask;
  input wire [OUT_W-1:0] cmp_third_out;
  input wire [OUT_W-1:0] cmp_check_out_d2;
  input wire [OUT_W-1:0] cmp_main_out_d4;

  input wire [CW_REG_DATA_W-1:0] cmp_selftest_period;

  // alarm
  output wire cmp_armed;
  output wire cmp_rail_a;
  output wire cmp_rail_b_n;
  output wire cmp_alarm;
  output wire cmp_window_a;
  output wire cmp_window_b;
  output reg cmp_pair_fault;

  // third-core alarm and vote
  output wire cmp_third_alarm;
  output wire cmp_vote_main;
  output wire cmp_vote_check;
  output wire cmp_vote_split;

  // self-test
  output wire cmp_selftest_fault;
  output wire cmp_selftest_busy;
  output wire [CW_REG_DATA_W-1:0] cmp_selftest_status;

  wire [SIDE_LANES-1:0] cmp_inject_a;
  wire [SIDE_LANES-1:0] cmp_inject_b;
  wire cmp_round_done;
  wire [SIDES*SIDE_LANES-1:0] cmp_inject;
  wire [SIDES*LANES-1:0] cmp_lane_q;
  wire [SIDES*SIDE_LANES-1:0] cmp_lane_all;
  wire [SIDES-1:0] cmp_armed_side;
  wire [SIDES-1:0] cmp_rail_side;
  wire [SIDES*VOTE_W-1:0] cmp_vote_side;
  wire [VOTE_W-1:0] cmp_vote_a;
  wire [VOTE_W-1:0] cmp_vote_b_n;
  wire cmp_third_window_a;
  wire cmp_third_window_b;
  wire cmp_main_invalid;
  wire cmp_vote_invalid;

  // lane geometry of the packed vote buses
  function integer lane_width;
    input integer lane;
    begin
      case (lane)
        LANE_FETCH: lane_width = FETCH_W;
        LANE_DATA: lane_width = DATA_W;
        LANE_DEV: lane_width = DEV_W;
        LANE_RETIRE: lane_width = RETIRE_W;
        LANE_SIG: lane_width = SIG_W;
        LANE_CKPT: lane_width = CKPT_W;
        default: lane_width = STATUS_W;
      endcase
    end
  endfunction

  function integer lane_lsb;
    input integer lane;
    integer later;
    begin
      lane_lsb = 0;
      for (later = lane + 1; later < LANES; later = later + 1) begin
        lane_lsb = lane_lsb + lane_width(later);
      end
    end
  endfunction

  assign cmp_inject = {cmp_inject_b, cmp_inject_a};

  // comparator A (side 0) and comparator B (side 1), each with its own lanes, arming and rail
  genvar side;
  genvar lane;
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_FETCH]),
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_DATA]),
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_DEV]),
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_RETIRE]),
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_SIG]),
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_CKPT]),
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
          .lane_inject    (cmp_inject[side*SIDE_LANES+LANE_STATUS]),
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

      // vote compares of this comparator
      if (TRIPLE != 0) begin : g_vote
        reg [VOTE_FILL-1:0] vote_fill_q;
        reg vote_armed_lane_q;
        reg [VOTE_W-1:0] vote_q;
        wire vote_armed;
        wire vote_live;
        wire [LANES-1:0] vote_check_lane_q;
        wire [LANES-1:0] vote_main_lane_q;
        wire [VOTE_W-1:0] vote_d;

        // armed once the third core has filled its four-cycle delay after reset or a mask
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            vote_fill_q <= {VOTE_FILL{1'b0}};
            vote_armed_lane_q <= 1'b0;
          end else begin
            vote_fill_q <= (cmp_third_mask || !cmp_triple) ? {VOTE_FILL{1'b0}} :
                {vote_fill_q[VOTE_FILL-2:0], 1'b1};
            vote_armed_lane_q <= vote_armed;
          end
        end

        assign vote_armed = vote_fill_q[VOTE_FILL-1] & ~cmp_third_mask & cmp_triple;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          localparam integer LSB = lane_lsb(lane);
          localparam integer WIDTH = lane_width(lane);

          // the self-test flips the comparator's copy of the third core's value
          cw_cmp_lane #(
              .WIDTH(WIDTH)
          ) u_lane_third_check (
              .clk            (clk),
              .rst_n          (rst_n),
              .lane_main      (cmp_check_out_d2[LSB+:WIDTH]),
              .lane_check     (cmp_third_out[LSB+:WIDTH]),
              .lane_inject    (cmp_inject[side*SIDE_LANES+LANES+lane]),
              .lane_advance   (cmp_round_done),
              .lane_mismatch_q(vote_check_lane_q[lane])
          );

          cw_cmp_lane #(
              .WIDTH(WIDTH)
          ) u_lane_third_main (
              .clk            (clk),
              .rst_n          (rst_n),
              .lane_main      (cmp_main_out_d4[LSB+:WIDTH]),
              .lane_check     (cmp_third_out[LSB+:WIDTH]),
              .lane_inject    (cmp_inject[side*SIDE_LANES+2*LANES+lane]),
              .lane_advance   (cmp_round_done),
              .lane_mismatch_q(vote_main_lane_q[lane])
          );
        end

        // results of this comparator, cleared while the third mask is high
        assign vote_live = vote_armed_lane_q & ~cmp_third_mask;
        assign vote_d[VOTE_THIRD] = vote_live & (|{vote_check_lane_q, vote_main_lane_q});
        assign vote_d[VOTE_MAIN] = vote_live & ~(|vote_main_lane_q);
        assign vote_d[VOTE_CHECK] = vote_live & ~(|vote_check_lane_q);
        assign vote_d[VOTE_SPLIT] = vote_live & ~(|(vote_check_lane_q & vote_main_lane_q)) &
            (|vote_check_lane_q) & (|vote_main_lane_q);

        // B keeps every result inverted, as its rail
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            vote_q <= {VOTE_W{RAIL_INVERT[side]}};
          end else begin
            vote_q <= vote_d ^ {VOTE_W{RAIL_INVERT[side]}};
          end
        end

        assign cmp_vote_side[side*VOTE_W+:VOTE_W] = vote_q;
        assign cmp_lane_all[side*SIDE_LANES+:SIDE_LANES] = {
          vote_main_lane_q, vote_check_lane_q, cmp_lane_q[side*LANES+:LANES]
        };
      end else begin : g_no_vote
        assign cmp_vote_side[side*VOTE_W+:VOTE_W] = {VOTE_W{RAIL_INVERT[side]}};
        assign cmp_lane_all[side*SIDE_LANES+:SIDE_LANES] = cmp_lane_q[side*LANES+:LANES];
      end
    end
  endgenerate

  // dual rail: A drives the true rail, B the inverted one
  assign cmp_rail_a = cmp_rail_side[0];
  assign cmp_rail_b_n = cmp_rail_side[1];
  assign cmp_armed = cmp_armed_side[0];

  // in a self-test step the alarm comes from the comparator not under test
  assign cmp_alarm = cmp_window_a ? ~cmp_rail_b_n :
      (cmp_window_b ? cmp_rail_a : (cmp_rail_a | ~cmp_rail_b_n));

  // vote outputs claim agreement only when both comparators do
  assign cmp_vote_a = cmp_vote_side[0+:VOTE_W];
  assign cmp_vote_b_n = cmp_vote_side[VOTE_W+:VOTE_W];

  assign cmp_third_alarm = cmp_third_window_a ? ~cmp_vote_b_n[VOTE_THIRD] :
      (cmp_third_window_b ? cmp_vote_a[VOTE_THIRD] :
      (cmp_vote_a[VOTE_THIRD] | ~cmp_vote_b_n[VOTE_THIRD]));
  assign cmp_vote_main = cmp_third_window_a ? ~cmp_vote_b_n[VOTE_MAIN] :
      (cmp_third_window_b ? cmp_vote_a[VOTE_MAIN] :
      (cmp_vote_a[VOTE_MAIN] & ~cmp_vote_b_n[VOTE_MAIN]));
  assign cmp_vote_check = cmp_third_window_a ? ~cmp_vote_b_n[VOTE_CHECK] :
      (cmp_third_window_b ? cmp_vote_a[VOTE_CHECK] :
      (cmp_vote_a[VOTE_CHECK] & ~cmp_vote_b_n[VOTE_CHECK]));
  assign cmp_vote_split = cmp_third_window_a ? ~cmp_vote_b_n[VOTE_SPLIT] :
      (cmp_third_window_b ? cmp_vote_a[VOTE_SPLIT] :
      (cmp_vote_a[VOTE_SPLIT] & ~cmp_vote_b_n[VOTE_SPLIT]));

  // a disagreement on the alarm or on any vote result is a pair fault
  assign cmp_main_invalid = ~cmp_window_a & ~cmp_window_b & (cmp_rail_a == cmp_rail_b_n);
  assign cmp_vote_invalid = ~cmp_third_window_a & ~cmp_third_window_b &
      (|(cmp_vote_a ~^ cmp_vote_b_n));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_pair_fault <= 1'b0;
    end else begin
      cmp_pair_fault <= cmp_main_invalid | cmp_vote_invalid;
    end
  end

  cw_cmp_selftest #(
      .LANES(LANES),
      .SETS (SETS)
  ) u_selftest (
      .clk              (clk),
      .rst_n            (rst_n),
      .st_triple        (cmp_triple),
      .st_mask          (cmp_mask),
      .st_third_mask    (cmp_third_mask),
      .st_lane_a        (cmp_lane_all[0+:SIDE_LANES]),
      .st_lane_b        (cmp_lane_all[SIDE_LANES+:SIDE_LANES]),
      .st_rail_a        (cmp_rail_a),
      .st_rail_b_n      (cmp_rail_b_n),
      .st_third_rail_a  (cmp_vote_a[VOTE_THIRD]),
      .st_third_rail_b_n(cmp_vote_b_n[VOTE_THIRD]),
      .st_vote_main_a   (cmp_vote_a[VOTE_MAIN]),
      .st_vote_main_b_n (cmp_vote_b_n[VOTE_MAIN]),
      .st_vote_check_a  (cmp_vote_a[VOTE_CHECK]),
      .st_vote_check_b_n(cmp_vote_b_n[VOTE_CHECK]),
      .st_period        (cmp_selftest_period),
      .st_inject_a      (cmp_inject_a),
      .st_inject_b      (cmp_inject_b),
      .st_round_done    (cmp_round_done),
      .st_window_a      (cmp_window_a),
      .st_window_b      (cmp_window_b),
      .st_third_window_a(cmp_third_window_a),
      .st_third_window_b(cmp_third_window_b),
      .st_fault         (cmp_selftest_fault),
      .st_busy          (cmp_selftest_busy),
      .st_status        (cmp_selftest_status)
  );

  // without triple-core mode the vote inputs have no compare
  generate
    if (TRIPLE == 0) begin : g_no_triple
      wire unused_vote_inputs = &{
        1'b0, cmp_triple, cmp_third_mask, cmp_third_out, cmp_check_out_d2, cmp_main_out_d4
      };
    end
  endgenerate

endmodule
