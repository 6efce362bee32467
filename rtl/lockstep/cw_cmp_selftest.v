module cw_cmp_selftest (
    clk,
    rst_n,
    st_triple,
    st_mask,
    st_third_mask,
    st_lane_a,
    st_lane_b,
    st_rail_a,
    st_rail_b_n,
    st_third_rail_a,
    st_third_rail_b_n,
    st_vote_main_a,
    st_vote_main_b_n,
    st_vote_check_a,
    st_vote_check_b_n,
    st_period,
    st_inject_a,
    st_inject_b,
    st_round_done,
    st_window_a,
    st_window_b,
    st_third_window_a,
    st_third_window_b,
    st_fault,
    st_busy,
    st_status
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  parameter LANES = 7;
  parameter SETS = 1;

  localparam LANE_W = 3;
  localparam [LANE_W-1:0] LAST_LANE = LANES - 1;
  localparam PASS_W = 16;
  localparam SIDE_LANES = SETS * LANES;
  localparam VOTE_FILL = 2 * CW_SKEW_CYCLES;

  // compare sets: main against checker, third core against checker, third core against main
  localparam SET_W = 2;
  localparam [SET_W-1:0] SET_MAIN = 2'd0;
  localparam [SET_W-1:0] SET_THIRD_CHECK = 2'd1;
  localparam [SET_W-1:0] LAST_SET = SETS - 1;

  // side under test
  localparam SIDE_A = 1'b0;
  localparam SIDE_B = 1'b1;

  input wire clk;
  input wire rst_n;

  // comparator state
  input wire st_triple;
  input wire st_mask;
  input wire st_third_mask;
  input wire [SIDE_LANES-1:0] st_lane_a;
  input wire [SIDE_LANES-1:0] st_lane_b;
  input wire st_rail_a;
  input wire st_rail_b_n;
  input wire st_third_rail_a;
  input wire st_third_rail_b_n;
  input wire st_vote_main_a;
  input wire st_vote_main_b_n;
  input wire st_vote_check_a;
  input wire st_vote_check_b_n;
  input wire [CW_REG_DATA_W-1:0] st_period;

  // injection and alarm steering
  output reg [SIDE_LANES-1:0] st_inject_a;
  output reg [SIDE_LANES-1:0] st_inject_b;
  output wire st_round_done;
  output wire st_window_a;
  output wire st_window_b;
  output wire st_third_window_a;
  output wire st_third_window_b;

  // result
  output reg st_fault;
  output wire st_busy;
  output wire [CW_REG_DATA_W-1:0] st_status;

  reg st_boot_done_q;
  reg st_pending_q;
  reg st_side_q;
  reg [SET_W-1:0] st_set_q;
  reg [LANE_W-1:0] st_lane_q;
  reg st_fail_q;
  reg st_fail_side_q;
  reg [SET_W-1:0] st_fail_set_q;
  reg [LANE_W-1:0] st_fail_lane_q;
  reg [PASS_W-1:0] st_pass_count_q;
  reg st_triple_q;
  reg st_restart_q;

  reg st_step1_q;
  reg st_step2_q;
  reg st_lane_ok_q;
  reg st_enable1_q;
  reg st_enable2_q;
  reg [CW_SKEW_CYCLES-1:0] st_fill_q;
  reg [VOTE_FILL-1:0] st_vote_fill_q;

  wire [SIDE_LANES-1:0] st_lane_select;
  wire st_triple_on;
  wire st_mode_change;
  wire st_armed;
  wire st_vote_armed;
  wire st_vote_step;
  wire st_set_armed;
  wire st_set_mask;
  wire st_set_last;
  wire st_step0;
  wire st_in_flight;
  wire st_issue;
  wire st_restart;
  wire st_rail_fired;
  wire st_other_fired;
  wire st_result_dropped;
  wire st_step_pass;
  wire st_step_done;
  wire st_last_step;
  wire st_periodic_due;
  wire st_periodic_on;

  // own copies of the arming, so a dead arming flop in either comparator fails its steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_fill_q <= {CW_SKEW_CYCLES{1'b0}};
    end else if (st_mask) begin
      st_fill_q <= {CW_SKEW_CYCLES{1'b0}};
    end else begin
      st_fill_q <= {st_fill_q[CW_SKEW_CYCLES-2:0], 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_vote_fill_q <= {VOTE_FILL{1'b0}};
    end else if (st_third_mask || !st_triple_on) begin
      st_vote_fill_q <= {VOTE_FILL{1'b0}};
    end else begin
      st_vote_fill_q <= {st_vote_fill_q[VOTE_FILL-2:0], 1'b1};
    end
  end

  assign st_triple_on = (SETS > 1) && st_triple;
  assign st_armed = st_fill_q[CW_SKEW_CYCLES-1] & ~st_mask;
  assign st_vote_armed = st_vote_fill_q[VOTE_FILL-1] & ~st_third_mask & st_triple_on;

  // set under the pointer
  assign st_vote_step = (st_set_q != SET_MAIN);
  assign st_set_armed = st_vote_step ? st_vote_armed : st_armed;
  assign st_set_mask = st_vote_step ? st_third_mask : st_mask;
  assign st_set_last = (st_set_q == LAST_SET) || !st_triple_q;

  // a change of the mode starts the boot round again, so the vote lanes are tested before use
  assign st_mode_change = st_triple_on ^ st_triple_q;
  assign st_restart = st_restart_q & ~st_in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_triple_q  <= 1'b0;
      st_restart_q <= 1'b0;
    end else begin
      st_triple_q <= st_triple_on;
      if (st_mode_change) begin
        st_restart_q <= 1'b1;
      end else if (!st_in_flight) begin
        st_restart_q <= 1'b0;
      end
    end
  end

  // step issue
  assign st_step0 = |{st_inject_a, st_inject_b};
  assign st_in_flight = st_step0 | st_step1_q | st_step2_q;
  assign st_issue = (~st_boot_done_q | st_pending_q | st_periodic_due) & st_set_armed &
      ~st_in_flight & ~st_restart_q & ~st_mode_change;

  genvar select;
  generate
    for (select = 0; select < SIDE_LANES; select = select + 1) begin : g_select
      localparam integer SELECT_SET = select / LANES;
      localparam integer SELECT_LANE = select % LANES;

      assign st_lane_select[select] = (st_set_q == SELECT_SET[SET_W-1:0]) &&
          (st_lane_q == SELECT_LANE[LANE_W-1:0]);
    end
  endgenerate

  // injection is registered, so the lane compares it in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_inject_a <= {SIDE_LANES{1'b0}};
      st_inject_b <= {SIDE_LANES{1'b0}};
    end else begin
      st_inject_a <= (st_issue && st_side_q == SIDE_A) ? st_lane_select : {SIDE_LANES{1'b0}};
      st_inject_b <= (st_issue && st_side_q == SIDE_B) ? st_lane_select : {SIDE_LANES{1'b0}};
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
      st_enable1_q <= st_step0 & st_set_armed;
      st_enable2_q <= st_enable1_q & ~st_set_mask;
    end
  end

  // the rails under test are excluded from the alarm and the pair check in this cycle only
  assign st_window_a = st_step2_q & (st_side_q == SIDE_A) & ~st_vote_step;
  assign st_window_b = st_step2_q & (st_side_q == SIDE_B) & ~st_vote_step;
  assign st_third_window_a = st_step2_q & (st_side_q == SIDE_A) & st_vote_step;
  assign st_third_window_b = st_step2_q & (st_side_q == SIDE_B) & st_vote_step;

  // step result
  assign st_rail_fired = st_vote_step ?
      ((st_side_q == SIDE_A) ? st_third_rail_a : ~st_third_rail_b_n) :
      ((st_side_q == SIDE_A) ? st_rail_a : ~st_rail_b_n);
  assign st_other_fired = st_vote_step ?
      ((st_side_q == SIDE_A) ? ~st_third_rail_b_n : st_third_rail_a) :
      ((st_side_q == SIDE_A) ? ~st_rail_b_n : st_rail_a);

  // a vote step also drops the agreement that its set reports
  assign st_result_dropped = !st_vote_step ? 1'b1 : (st_set_q == SET_THIRD_CHECK) ?
      ((st_side_q == SIDE_A) ? ~st_vote_check_a : st_vote_check_b_n) :
      ((st_side_q == SIDE_A) ? ~st_vote_main_a : st_vote_main_b_n);

  assign st_step_pass = st_lane_ok_q & st_rail_fired & st_result_dropped;

  // a masked rail or a real mismatch in the same compare voids the step, which is then issued
  // again, because a real difference on the flipped bit would cancel the flip
  assign st_step_done = st_step2_q & st_enable2_q & ~st_other_fired;
  assign st_last_step = (st_side_q == SIDE_B) && (st_lane_q == LAST_LANE) && st_set_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_fault <= 1'b0;
    end else begin
      st_fault <= st_step_done & ~st_step_pass;
    end
  end

  // each lane moves its own flipped bit on when a round completes
  assign st_round_done = st_step_done & st_last_step;

  // lane pointer, every set of A and then of B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_side_q <= SIDE_A;
      st_set_q <= SET_MAIN;
      st_lane_q <= {LANE_W{1'b0}};
      st_boot_done_q <= 1'b0;
      st_pass_count_q <= {PASS_W{1'b0}};
    end else if (st_restart) begin
      st_side_q <= SIDE_A;
      st_set_q <= SET_MAIN;
      st_lane_q <= {LANE_W{1'b0}};
      st_boot_done_q <= 1'b0;
    end else if (st_step_done) begin
      if (st_last_step) begin
        st_side_q <= SIDE_A;
        st_set_q <= SET_MAIN;
        st_lane_q <= {LANE_W{1'b0}};
        st_boot_done_q <= 1'b1;
        if (~&st_pass_count_q) begin
          st_pass_count_q <= st_pass_count_q + 1'b1;
        end
      end else if (st_lane_q == LAST_LANE && st_set_last) begin
        st_side_q <= SIDE_B;
        st_set_q  <= SET_MAIN;
        st_lane_q <= {LANE_W{1'b0}};
      end else if (st_lane_q == LAST_LANE) begin
        st_set_q  <= st_set_q + 1'b1;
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
      st_fail_set_q <= SET_MAIN;
      st_fail_lane_q <= {LANE_W{1'b0}};
    end else if (st_step_done && !st_step_pass && !st_fail_q) begin
      st_fail_q <= 1'b1;
      st_fail_side_q <= st_side_q;
      st_fail_set_q <= st_set_q;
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
    end else if (st_step_done || st_restart) begin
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
  assign st_status[CW_SELFTEST_NEXT_SET_LSB-1:CW_SELFTEST_FAIL_SET_LSB] = st_fail_set_q;
  assign st_status[CW_SELFTEST_PASS_LSB-1:CW_SELFTEST_NEXT_SET_LSB] = st_set_q;
  assign st_status[CW_REG_DATA_W-1:CW_SELFTEST_PASS_LSB] = st_pass_count_q;

endmodule
