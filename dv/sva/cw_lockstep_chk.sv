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
    cmp_inject_b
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

  localparam LANES = 7;
  localparam CMP_STAGES = CW_ALARM_LATENCY - CW_SKEW_CYCLES;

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
  input wire [LANES-1:0] cmp_inject_a;
  input wire [LANES-1:0] cmp_inject_b;

  // own view of arming: compares count from the third cycle after reset or mask
  reg [CW_SKEW_CYCLES-1:0] chk_fill_q;
  wire chk_armed;
  wire [LANES-1:0] chk_lane_diff;
  wire chk_diff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fill_q <= '0;
    end else begin
      chk_fill_q <= cmp_mask ? '0 : {chk_fill_q[CW_SKEW_CYCLES-2:0], 1'b1};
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
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          chk_armed && chk_lane_diff[lane], CMP_STAGES
      ) && !$past(
          cmp_mask
      ) |-> cmp_alarm);

      a_lane_rail_a :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          chk_armed && chk_lane_diff[lane], CMP_STAGES
      ) && !$past(
          cmp_mask
      ) && !cmp_window_a |-> cmp_rail_a);

      a_lane_rail_b :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          chk_armed && chk_lane_diff[lane], CMP_STAGES
      ) && !$past(
          cmp_mask
      ) && !cmp_window_b |-> !cmp_rail_b_n);
    end
  endgenerate

  // no alarm without an armed difference two cycles earlier
  a_alarm_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_alarm |-> $past(
      chk_armed && chk_diff, CMP_STAGES
  ));

  a_rail_a_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_rail_a && !cmp_window_a |-> $past(
      chk_armed && chk_diff, CMP_STAGES
  ));

  a_rail_b_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !cmp_rail_b_n && !cmp_window_b |-> $past(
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
      !cmp_window_a && !cmp_window_b && (cmp_rail_a == cmp_rail_b_n)
  ));

  // one comparator and one lane under test at a time
  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmp_window_a && cmp_window_b));

  a_one_inject :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cmp_inject_a, cmp_inject_b}));

  a_window_follows_inject :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_window_a || cmp_window_b |-> $past(
      |{cmp_inject_a, cmp_inject_b}, CMP_STAGES
  ));

endmodule

bind cw_cmp cw_lockstep_chk #(
    .FETCH_W (FETCH_W),
    .DATA_W  (DATA_W),
    .DEV_W   (DEV_W),
    .RETIRE_W(RETIRE_W),
    .SIG_W   (SIG_W),
    .CKPT_W  (CKPT_W),
    .STATUS_W(STATUS_W)
) u_lockstep_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmp_mask        (cmp_mask),
    .cmp_main_fetch  (cmp_main_fetch),
    .cmp_check_fetch (cmp_check_fetch),
    .cmp_main_data   (cmp_main_data),
    .cmp_check_data  (cmp_check_data),
    .cmp_main_dev    (cmp_main_dev),
    .cmp_check_dev   (cmp_check_dev),
    .cmp_main_retire (cmp_main_retire),
    .cmp_check_retire(cmp_check_retire),
    .cmp_main_sig    (cmp_main_sig),
    .cmp_check_sig   (cmp_check_sig),
    .cmp_main_ckpt   (cmp_main_ckpt),
    .cmp_check_ckpt  (cmp_check_ckpt),
    .cmp_main_status (cmp_main_status),
    .cmp_check_status(cmp_check_status),
    .cmp_rail_a      (cmp_rail_a),
    .cmp_rail_b_n    (cmp_rail_b_n),
    .cmp_alarm       (cmp_alarm),
    .cmp_pair_fault  (cmp_pair_fault),
    .cmp_window_a    (cmp_window_a),
    .cmp_window_b    (cmp_window_b),
    .cmp_inject_a    (cmp_inject_a),
    .cmp_inject_b    (cmp_inject_b)
);
