module cw_lockstep_chk (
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
    cmp_rail_a,
    cmp_rail_b_n,
    cmp_alarm,
    cmp_pair_fault,
    cmp_window_a,
    cmp_window_b,
    cmp_inject_a,
    cmp_inject_b,
    cmp_triple,
    cmp_third_mask,
    cmp_third_out,
    cmp_check_out_d2,
    cmp_main_out_d4,
    cmp_third_alarm,
    cmp_vote_main,
    cmp_vote_check,
    cmp_vote_split,
    cmp_vote_a,
    cmp_vote_b_n,
    cmp_third_window_a,
    cmp_third_window_b
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter FETCH_W = 33;
  parameter DATA_W = 104;
  parameter DEV_W = 101;
  parameter RETIRE_W = 302;
  parameter SIG_W = 64;
  parameter CKPT_W = 66;
  parameter STATUS_W = 5;
  parameter TRIPLE = 1;

  localparam LANES = 7;
  localparam CMP_STAGES = CW_ALARM_LATENCY - CW_SKEW_CYCLES;
  localparam SIDE_LANES = (TRIPLE != 0) ? 3 * LANES : LANES;
  localparam OUT_W = FETCH_W + DATA_W + DEV_W + RETIRE_W + SIG_W + CKPT_W + STATUS_W;
  localparam VOTE_FILL = 2 * CW_SKEW_CYCLES;
  localparam VOTE_W = 4;

  input wire clk;
  // disable iff reads the reset as a level
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire cmp_mask;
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
  input wire cmp_rail_a;
  input wire cmp_rail_b_n;
  input wire cmp_alarm;
  input wire cmp_pair_fault;
  input wire cmp_window_a;
  input wire cmp_window_b;
  input wire [SIDE_LANES-1:0] cmp_inject_a;
  input wire [SIDE_LANES-1:0] cmp_inject_b;
  input wire cmp_triple;
  input wire cmp_third_mask;
  input wire [OUT_W-1:0] cmp_third_out;
  input wire [OUT_W-1:0] cmp_check_out_d2;
  input wire [OUT_W-1:0] cmp_main_out_d4;
  input wire cmp_third_alarm;
  input wire cmp_vote_main;
  input wire cmp_vote_check;
  input wire cmp_vote_split;
  input wire [VOTE_W-1:0] cmp_vote_a;
  input wire [VOTE_W-1:0] cmp_vote_b_n;
  input wire cmp_third_window_a;
  input wire cmp_third_window_b;

  // own view of arming: compares count from the third cycle after reset or mask
  reg [CW_SKEW_CYCLES-1:0] chk_fill_q;
  wire chk_armed;
  wire [LANES-1:0] chk_lane_diff;
  wire chk_diff;

  // bit n is set once the sample n cycles back lies in the last reset or after it. a $past
  // deeper than one cycle is qualified by its bit, so that a sample from before a one-cycle
  // reset reads as zero, as after a longer reset.
  reg [CMP_STAGES:1] chk_history_q;
  wire chk_past_valid = chk_history_q[CMP_STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fill_q <= '0;
      chk_history_q <= {{(CMP_STAGES - 1) {1'b0}}, 1'b1};
    end else begin
      chk_fill_q <= cmp_mask ? '0 : {chk_fill_q[CW_SKEW_CYCLES-2:0], 1'b1};
      chk_history_q <= {chk_history_q[CMP_STAGES-1:1], 1'b1};
    end
  end

  assign chk_armed = chk_fill_q[CW_SKEW_CYCLES-1] && !cmp_mask;

  assign chk_lane_diff = {
    cmp_main_status != cmp_check_status,
    cmp_main_ckpt != cmp_check_ckpt,
    cmp_main_sig != cmp_check_sig,
    cmp_main_retire != cmp_check_retire,
    cmp_main_dev != cmp_check_dev,
    cmp_main_data != cmp_check_data,
    cmp_main_fetch != cmp_check_fetch
  };
  assign chk_diff = |chk_lane_diff;

  // a difference in any lane of an armed compare raises the alarm two cycles later,
  // which is four cycles after the main core drove it, on both rails
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      a_lane_alarm :
      assert property (@(posedge clk) disable iff (!rst_n) chk_past_valid && $past(
          chk_armed && chk_lane_diff[lane], CMP_STAGES
      ) && !$past(
          cmp_mask
      ) |-> cmp_alarm);

      a_lane_rail_a :
      assert property (@(posedge clk) disable iff (!rst_n) chk_past_valid && $past(
          chk_armed && chk_lane_diff[lane], CMP_STAGES
      ) && !$past(
          cmp_mask
      ) && !cmp_window_a |-> cmp_rail_a);

      a_lane_rail_b :
      assert property (@(posedge clk) disable iff (!rst_n) chk_past_valid && $past(
          chk_armed && chk_lane_diff[lane], CMP_STAGES
      ) && !$past(
          cmp_mask
      ) && !cmp_window_b |-> !cmp_rail_b_n);
    end
  endgenerate

  // no alarm without an armed difference two cycles earlier
  a_alarm_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_alarm |-> chk_past_valid && $past(
      chk_armed && chk_diff, CMP_STAGES
  ));

  a_rail_a_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_rail_a && !cmp_window_a |-> chk_past_valid && $past(
      chk_armed && chk_diff, CMP_STAGES
  ));

  a_rail_b_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmp_rail_b_n && !cmp_window_b |-> chk_past_valid && $past(
      chk_armed && chk_diff, CMP_STAGES
  ));

  // masked compares never reach a rail
  a_mask_clears_rails :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cmp_mask
  ) |-> !cmp_rail_a && cmp_rail_b_n);

  // pair valid outside self-test steps, and the pair fault follows an invalid pair
  a_pair_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmp_window_a && !cmp_window_b |-> cmp_rail_a != cmp_rail_b_n);

  a_pair_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_pair_fault |-> $past(
      (!cmp_window_a && !cmp_window_b && (cmp_rail_a == cmp_rail_b_n)) ||
      (!cmp_third_window_a && !cmp_third_window_b && (cmp_vote_a != ~cmp_vote_b_n))
  ));

  // one comparator and one lane under test at a time
  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmp_window_a && cmp_window_b));

  a_one_inject :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cmp_inject_a, cmp_inject_b}));

  a_window_follows_inject :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_window_a || cmp_window_b |-> chk_past_valid && $past(
      |{cmp_inject_a, cmp_inject_b}, CMP_STAGES
  ));

  a_one_window_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((cmp_window_a || cmp_window_b) && (cmp_third_window_a || cmp_third_window_b)));

  // vote compares: the third core against the checker delayed two cycles and the main core
  // delayed four, from the fourth cycle after reset or the third mask, in triple-core mode only
  generate
    if (TRIPLE != 0) begin : g_vote
      reg [VOTE_FILL-1:0] chk_vote_fill_q;
      wire chk_vote_armed;
      wire chk_diff_check;
      wire chk_diff_main;
      wire chk_split;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chk_vote_fill_q <= '0;
        end else begin
          chk_vote_fill_q <= (cmp_third_mask || !cmp_triple) ? '0 :
              {chk_vote_fill_q[VOTE_FILL-2:0], 1'b1};
        end
      end

      assign chk_vote_armed = chk_vote_fill_q[VOTE_FILL-1] && !cmp_third_mask && cmp_triple;
      assign chk_diff_check = cmp_third_out != cmp_check_out_d2;
      assign chk_diff_main  = cmp_third_out != cmp_main_out_d4;

      // a lane splits when it agrees with one side only; whole lanes are compared, so the
      // checker recomputes the lane boundaries
      wire [LANES-1:0] chk_lane_check;
      wire [LANES-1:0] chk_lane_main;
      assign chk_lane_check = {
        cmp_third_out[OUT_W-1-:FETCH_W] != cmp_check_out_d2[OUT_W-1-:FETCH_W],
        cmp_third_out[OUT_W-FETCH_W-1-:DATA_W] != cmp_check_out_d2[OUT_W-FETCH_W-1-:DATA_W],
        cmp_third_out[OUT_W-FETCH_W-DATA_W-1-:DEV_W] !=
            cmp_check_out_d2[OUT_W-FETCH_W-DATA_W-1-:DEV_W],
        cmp_third_out[STATUS_W+CKPT_W+SIG_W+:RETIRE_W] !=
            cmp_check_out_d2[STATUS_W+CKPT_W+SIG_W+:RETIRE_W],
        cmp_third_out[STATUS_W+CKPT_W+:SIG_W] != cmp_check_out_d2[STATUS_W+CKPT_W+:SIG_W],
        cmp_third_out[STATUS_W+:CKPT_W] != cmp_check_out_d2[STATUS_W+:CKPT_W],
        cmp_third_out[0+:STATUS_W] != cmp_check_out_d2[0+:STATUS_W]
      };
      assign chk_lane_main = {
        cmp_third_out[OUT_W-1-:FETCH_W] != cmp_main_out_d4[OUT_W-1-:FETCH_W],
        cmp_third_out[OUT_W-FETCH_W-1-:DATA_W] != cmp_main_out_d4[OUT_W-FETCH_W-1-:DATA_W],
        cmp_third_out[OUT_W-FETCH_W-DATA_W-1-:DEV_W] !=
            cmp_main_out_d4[OUT_W-FETCH_W-DATA_W-1-:DEV_W],
        cmp_third_out[STATUS_W+CKPT_W+SIG_W+:RETIRE_W] !=
            cmp_main_out_d4[STATUS_W+CKPT_W+SIG_W+:RETIRE_W],
        cmp_third_out[STATUS_W+CKPT_W+:SIG_W] != cmp_main_out_d4[STATUS_W+CKPT_W+:SIG_W],
        cmp_third_out[STATUS_W+:CKPT_W] != cmp_main_out_d4[STATUS_W+:CKPT_W],
        cmp_third_out[0+:STATUS_W] != cmp_main_out_d4[0+:STATUS_W]
      };
      assign chk_split = ((chk_lane_check & chk_lane_main) == '0) && chk_diff_check &&
          chk_diff_main;

      // third-core alarm exactly two cycles after the third core drives a divergent value
      a_third_alarm :
      assert property (@(posedge clk) disable iff (!rst_n) chk_past_valid && $past(
          chk_vote_armed && (chk_diff_check || chk_diff_main), CMP_STAGES
      ) && !$past(
          cmp_third_mask
      ) |-> cmp_third_alarm);

      a_third_alarm_cause :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmp_third_alarm |-> chk_past_valid && $past(
          chk_vote_armed && (chk_diff_check || chk_diff_main), CMP_STAGES
      ));

      // vote results of the same compare, and none while disarmed or masked
      a_vote_main :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmp_vote_main == (chk_past_valid && $past(
          chk_vote_armed && !chk_diff_main, CMP_STAGES
      ) && !$past(
          cmp_third_mask
      )));

      a_vote_check :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmp_vote_check == (chk_past_valid && $past(
          chk_vote_armed && !chk_diff_check, CMP_STAGES
      ) && !$past(
          cmp_third_mask
      )));

      a_vote_split :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmp_vote_split == (chk_past_valid && $past(
          chk_vote_armed && chk_split, CMP_STAGES
      ) && !$past(
          cmp_third_mask
      )));

      a_third_mask_clears :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          cmp_third_mask
      ) |-> !cmp_third_alarm && !cmp_vote_main && !cmp_vote_check && !cmp_vote_split);

      // both comparators agree on every vote result outside their self-test steps
      a_vote_pair_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cmp_third_window_a && !cmp_third_window_b |-> cmp_vote_a == ~cmp_vote_b_n);

      a_one_third_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(cmp_third_window_a && cmp_third_window_b));

      a_third_window_follows_inject :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmp_third_window_a || cmp_third_window_b |-> chk_past_valid && $past(
          |{cmp_inject_a[SIDE_LANES-1:LANES], cmp_inject_b[SIDE_LANES-1:LANES]}, CMP_STAGES
      ));
    end else begin : g_no_vote
      a_no_third_alarm :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cmp_third_alarm && !cmp_vote_main && !cmp_vote_check && !cmp_vote_split);
    end
  endgenerate

endmodule

bind cw_cmp cw_lockstep_chk #(
    .FETCH_W (FETCH_W),
    .DATA_W  (DATA_W),
    .DEV_W   (DEV_W),
    .RETIRE_W(RETIRE_W),
    .SIG_W   (SIG_W),
    .CKPT_W  (CKPT_W),
    .STATUS_W(STATUS_W),
    .TRIPLE  (TRIPLE)
) u_lockstep_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmp_mask          (cmp_mask),
    .cmp_main_fetch    (cmp_main_fetch),
    .cmp_check_fetch   (cmp_check_fetch),
    .cmp_main_data     (cmp_main_data),
    .cmp_check_data    (cmp_check_data),
    .cmp_main_dev      (cmp_main_dev),
    .cmp_check_dev     (cmp_check_dev),
    .cmp_main_retire   (cmp_main_retire),
    .cmp_check_retire  (cmp_check_retire),
    .cmp_main_sig      (cmp_main_sig),
    .cmp_check_sig     (cmp_check_sig),
    .cmp_main_ckpt     (cmp_main_ckpt),
    .cmp_check_ckpt    (cmp_check_ckpt),
    .cmp_main_status   (cmp_main_status),
    .cmp_check_status  (cmp_check_status),
    .cmp_rail_a        (cmp_rail_a),
    .cmp_rail_b_n      (cmp_rail_b_n),
    .cmp_alarm         (cmp_alarm),
    .cmp_pair_fault    (cmp_pair_fault),
    .cmp_window_a      (cmp_window_a),
    .cmp_window_b      (cmp_window_b),
    .cmp_inject_a      (cmp_inject_a),
    .cmp_inject_b      (cmp_inject_b),
    .cmp_triple        (cmp_triple),
    .cmp_third_mask    (cmp_third_mask),
    .cmp_third_out     (cmp_third_out),
    .cmp_check_out_d2  (cmp_check_out_d2),
    .cmp_main_out_d4   (cmp_main_out_d4),
    .cmp_third_alarm   (cmp_third_alarm),
    .cmp_vote_main     (cmp_vote_main),
    .cmp_vote_check    (cmp_vote_check),
    .cmp_vote_split    (cmp_vote_split),
    .cmp_vote_a        (cmp_vote_a),
    .cmp_vote_b_n      (cmp_vote_b_n),
    .cmp_third_window_a(cmp_third_window_a),
    .cmp_third_window_b(cmp_third_window_b)
);
