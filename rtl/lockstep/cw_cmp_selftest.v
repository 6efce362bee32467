module cw_cmp_selftest (
    clk,
    rst_n,
    st_mask,
    st_lane_a,
    st_lane_b,
    st_rail_a,
    st_rail_b_n,
    st_period,
    st_inject_a,
    st_inject_b,
    st_round_done,
    st_window_a,
    st_window_b,
    st_fault,
    st_busy,
    st_status
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  parameter LANES = 7;

  localparam LANE_W = 3;
  localparam [LANE_W-1:0] LAST_LANE = LANES - 1;
  localparam PASS_W = 16;

  // side under test
  localparam SIDE_A = 1'b0;
  localparam SIDE_B = 1'b1;

  input wire clk;
  input wire rst_n;

  // comparator state
  input wire st_mask;
  input wire [LANES-1:0] st_lane_a;
  input wire [LANES-1:0] st_lane_b;
  input wire st_rail_a;
  input wire st_rail_b_n;
  input wire [CW_REG_DATA_W-1:0] st_period;

  // injection and alarm steering
  output reg [LANES-1:0] st_inject_a;
  output reg [LANES-1:0] st_inject_b;
  output wire st_round_done;
  output wire st_window_a;
  output wire st_window_b;

  // result
  output reg st_fault;
  output wire st_busy;
  output wire [CW_REG_DATA_W-1:0] st_status;

  reg st_boot_done_q;
  reg st_pending_q;
  reg st_side_q;
  reg [LANE_W-1:0] st_lane_q;
  reg st_fail_q;
  reg st_fail_side_q;
  reg [LANE_W-1:0] st_fail_lane_q;
  reg [PASS_W-1:0] st_pass_count_q;

  reg st_step1_q;
  reg st_step2_q;
  reg st_lane_ok_q;
  reg st_enable1_q;
  reg st_enable2_q;
  reg [CW_SKEW_CYCLES-1:0] st_fill_q;

  wire [LANES-1:0] st_lane_select;
  wire st_armed;
  wire st_step0;
  wire st_in_flight;
  wire st_issue;
  wire st_rail_fired;
  wire st_other_fired;
  wire st_step_pass;
  wire st_step_done;
  wire st_last_step;
  wire st_periodic_due;
  wire st_periodic_on;

  // own copy of the arming, so a dead arming flop in either comparator fails its steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_fill_q <= {CW_SKEW_CYCLES{1'b0}};
    end else if (st_mask) begin
      st_fill_q <= {CW_SKEW_CYCLES{1'b0}};
    end else begin
      st_fill_q <= {st_fill_q[CW_SKEW_CYCLES-2:0], 1'b1};
    end
  end

  assign st_armed = st_fill_q[CW_SKEW_CYCLES-1] & ~st_mask;

  // step issue
  assign st_step0 = |{st_inject_a, st_inject_b};
  assign st_in_flight = st_step0 | st_step1_q | st_step2_q;
  assign st_issue = (~st_boot_done_q | st_pending_q | st_periodic_due) & st_armed & ~st_in_flight;

  genvar select;
  generate
    for (select = 0; select < LANES; select = select + 1) begin : g_select
      assign st_lane_select[select] = (st_lane_q == select);
    end
  endgenerate

  // injection is registered, so the lane compares it in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_inject_a <= {LANES{1'b0}};
      st_inject_b <= {LANES{1'b0}};
    end else begin
      st_inject_a <= (st_issue && st_side_q == SIDE_A) ? st_lane_select : {LANES{1'b0}};
      st_inject_b <= (st_issue && st_side_q == SIDE_B) ? st_lane_select : {LANES{1'b0}};
    end
  end

  // step pipeline: lane flag one cycle after the inject, rail two cycles after
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_step1_q   <= 1'b0;
      st_step2_q   <= 1'b0;
      st_lane_ok_q <= 1'b0;
      st_enable1_q <= 1'b0;
      st_enable2_q <= 1'b0;
    end else begin
      st_step1_q   <= st_step0;
      st_step2_q   <= st_step1_q;
      st_lane_ok_q <= |(st_lane_select & ((st_side_q == SIDE_A) ? st_lane_a : st_lane_b));
      st_enable1_q <= st_step0 & st_armed;
      st_enable2_q <= st_enable1_q & ~st_mask;
    end
  end

  // the rail under test is excluded from the alarm and the pair check in this cycle only
  assign st_window_a = st_step2_q & (st_side_q == SIDE_A);
  assign st_window_b = st_step2_q & (st_side_q == SIDE_B);

  // step result
  assign st_rail_fired = (st_side_q == SIDE_A) ? st_rail_a : ~st_rail_b_n;
  assign st_other_fired = (st_side_q == SIDE_A) ? ~st_rail_b_n : st_rail_a;
  assign st_step_pass = st_lane_ok_q & st_rail_fired;

  // a masked rail or a real mismatch in the same compare voids the step, which is then issued
  // again, because a real difference on the flipped bit would cancel the flip
  assign st_step_done = st_step2_q & st_enable2_q & ~st_other_fired;
  assign st_last_step = (st_side_q == SIDE_B) && (st_lane_q == LAST_LANE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_fault <= 1'b0;
    end else begin
      st_fault <= st_step_done & ~st_step_pass;
    end
  end

  // each lane moves its own flipped bit on when a round completes
  assign st_round_done = st_step_done & st_last_step;

  // lane pointer, lanes of A then of B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_side_q <= SIDE_A;
      st_lane_q <= {LANE_W{1'b0}};
      st_boot_done_q <= 1'b0;
      st_pass_count_q <= {PASS_W{1'b0}};
    end else if (st_step_done) begin
      if (st_last_step) begin
        st_side_q <= SIDE_A;
        st_lane_q <= {LANE_W{1'b0}};
        st_boot_done_q <= 1'b1;
        if (~&st_pass_count_q) begin
          st_pass_count_q <= st_pass_count_q + 1'b1;
        end
      end else if (st_lane_q == LAST_LANE) begin
        st_side_q <= SIDE_B;
        st_lane_q <= {LANE_W{1'b0}};
      end else begin
        st_lane_q <= st_lane_q + 1'b1;
      end
    end
  end

  // first failure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_fail_q <= 1'b0;
      st_fail_side_q <= SIDE_A;
      st_fail_lane_q <= {LANE_W{1'b0}};
    end else if (st_step_done && !st_step_pass && !st_fail_q) begin
      st_fail_q <= 1'b1;
      st_fail_side_q <= st_side_q;
      st_fail_lane_q <= st_lane_q;
    end
  end

  // periodic steps
  generate
    if (CW_HAS_PERIODIC_SELFTEST != 0) begin : g_periodic
      reg [CW_REG_DATA_W-1:0] st_period_count_q;

      assign st_periodic_on  = st_boot_done_q & (st_period != {CW_REG_DATA_W{1'b0}});
      assign st_periodic_due = st_periodic_on & (st_period_count_q >= st_period);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_period_count_q <= {CW_REG_DATA_W{1'b0}};
        end else if (st_issue || !st_periodic_on) begin
          st_period_count_q <= {{(CW_REG_DATA_W - 1) {1'b0}}, 1'b1};
        end else if (!st_periodic_due) begin
          st_period_count_q <= st_period_count_q + 1'b1;
        end
      end
    end else begin : g_no_periodic
      // the period register has no effect in this build
      wire st_period_unused = |st_period;

      assign st_periodic_on  = 1'b0;
      assign st_periodic_due = 1'b0;
    end
  endgenerate

  // a step stays owed from its issue until it completes, so a void one is issued again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_pending_q <= 1'b0;
    end else if (st_step_done) begin
      st_pending_q <= 1'b0;
    end else if (st_issue) begin
      st_pending_q <= 1'b1;
    end
  end

  assign st_busy = ~st_boot_done_q | st_in_flight;

  assign st_status[CW_SELFTEST_BOOT_DONE] = st_boot_done_q;
  assign st_status[CW_SELFTEST_FAIL] = st_fail_q;
  assign st_status[CW_SELFTEST_BUSY] = st_busy;
  assign st_status[CW_SELFTEST_PERIODIC] = st_periodic_on;
  assign st_status[CW_SELFTEST_FAIL_SIDE-1:CW_SELFTEST_FAIL_LANE_LSB] = st_fail_lane_q;
  assign st_status[CW_SELFTEST_FAIL_SIDE] = st_fail_side_q;
  assign st_status[CW_SELFTEST_NEXT_SIDE-1:CW_SELFTEST_NEXT_LANE_LSB] = st_lane_q;
  assign st_status[CW_SELFTEST_NEXT_SIDE] = st_side_q;
  assign st_status[CW_SELFTEST_PASS_LSB-1:CW_SELFTEST_NEXT_SIDE+1] =
      {(CW_SELFTEST_PASS_LSB - CW_SELFTEST_NEXT_SIDE - 1) {1'b0}};
  assign st_status[CW_REG_DATA_W-1:CW_SELFTEST_PASS_LSB] = st_pass_count_q;

endmodule
