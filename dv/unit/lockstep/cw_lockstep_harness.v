module cw_lockstep_harness (
    clk,
    rst_n,
    mask,
    selftest_period,
    main_out,
    check_out,
    armed,
    rail_a,
    rail_b_n,
    alarm,
    window_a,
    window_b,
    pair_fault,
    selftest_fault,
    selftest_busy,
    selftest_status,
    triple,
    third_mask,
    third_out,
    third_alarm,
    vote_main,
    vote_check,
    vote_split
);

  parameter TRIPLE = 1;

  localparam FETCH_W = 33;
  localparam DATA_W = 104;
  localparam DEV_W = 101;
  localparam RETIRE_W = 302;
  localparam SIG_W = 64;
  localparam CKPT_W = 66;
  localparam STATUS_W = 5;

  localparam FETCH_LSB = 0;
  localparam DATA_LSB = FETCH_LSB + FETCH_W;
  localparam DEV_LSB = DATA_LSB + DATA_W;
  localparam RETIRE_LSB = DEV_LSB + DEV_W;
  localparam SIG_LSB = RETIRE_LSB + RETIRE_W;
  localparam CKPT_LSB = SIG_LSB + SIG_W;
  localparam STATUS_LSB = CKPT_LSB + CKPT_W;
  localparam TOTAL_W = STATUS_LSB + STATUS_W;

  input wire clk;
  input wire rst_n;
  input wire mask;
  input wire [31:0] selftest_period;
  input wire [TOTAL_W-1:0] main_out;
  input wire [TOTAL_W-1:0] check_out;
  output wire armed;
  output wire rail_a;
  output wire rail_b_n;
  output wire alarm;
  output wire window_a;
  output wire window_b;
  output wire pair_fault;
  output wire selftest_fault;
  output wire selftest_busy;
  output wire [31:0] selftest_status;
  input wire triple;
  input wire third_mask;
  input wire [TOTAL_W-1:0] third_out;
  output wire third_alarm;
  output wire vote_main;
  output wire vote_check;
  output wire vote_split;

  wire [TOTAL_W-1:0] main_delayed;
  wire [TOTAL_W-1:0] main_d4;
  wire [TOTAL_W-1:0] check_d2;
  wire [TOTAL_W-1:0] third_bus;
  wire [TOTAL_W-1:0] check_d2_bus;
  wire [TOTAL_W-1:0] main_d4_bus;

  // vote copies as in the pair
  cw_skew #(
      .WIDTH(TOTAL_W)
  ) u_main_vote_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew_in (main_delayed),
      .skew_out(main_d4)
  );

  cw_skew #(
      .WIDTH(TOTAL_W)
  ) u_check_vote_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew_in (check_out),
      .skew_out(check_d2)
  );

  // the comparator takes the vote buses with fetch in the top bits
  assign third_bus = {
    third_out[FETCH_LSB+:FETCH_W],
    third_out[DATA_LSB+:DATA_W],
    third_out[DEV_LSB+:DEV_W],
    third_out[RETIRE_LSB+:RETIRE_W],
    third_out[SIG_LSB+:SIG_W],
    third_out[CKPT_LSB+:CKPT_W],
    third_out[STATUS_LSB+:STATUS_W]
  };
  assign check_d2_bus = {
    check_d2[FETCH_LSB+:FETCH_W],
    check_d2[DATA_LSB+:DATA_W],
    check_d2[DEV_LSB+:DEV_W],
    check_d2[RETIRE_LSB+:RETIRE_W],
    check_d2[SIG_LSB+:SIG_W],
    check_d2[CKPT_LSB+:CKPT_W],
    check_d2[STATUS_LSB+:STATUS_W]
  };
  assign main_d4_bus = {
    main_d4[FETCH_LSB+:FETCH_W],
    main_d4[DATA_LSB+:DATA_W],
    main_d4[DEV_LSB+:DEV_W],
    main_d4[RETIRE_LSB+:RETIRE_W],
    main_d4[SIG_LSB+:SIG_W],
    main_d4[CKPT_LSB+:CKPT_W],
    main_d4[STATUS_LSB+:STATUS_W]
  };

  cw_skew #(
      .WIDTH(TOTAL_W)
  ) u_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew_in (main_out),
      .skew_out(main_delayed)
  );

  cw_cmp #(
      .FETCH_W (FETCH_W),
      .DATA_W  (DATA_W),
      .DEV_W   (DEV_W),
      .RETIRE_W(RETIRE_W),
      .SIG_W   (SIG_W),
      .CKPT_W  (CKPT_W),
      .STATUS_W(STATUS_W),
      .TRIPLE  (TRIPLE)
  ) u_cmp (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmp_mask           (mask),
      .cmp_main_fetch     (main_delayed[FETCH_LSB+:FETCH_W]),
      .cmp_check_fetch    (check_out[FETCH_LSB+:FETCH_W]),
      .cmp_main_data      (main_delayed[DATA_LSB+:DATA_W]),
      .cmp_check_data     (check_out[DATA_LSB+:DATA_W]),
      .cmp_main_dev       (main_delayed[DEV_LSB+:DEV_W]),
      .cmp_check_dev      (check_out[DEV_LSB+:DEV_W]),
      .cmp_main_retire    (main_delayed[RETIRE_LSB+:RETIRE_W]),
      .cmp_check_retire   (check_out[RETIRE_LSB+:RETIRE_W]),
      .cmp_main_sig       (main_delayed[SIG_LSB+:SIG_W]),
      .cmp_check_sig      (check_out[SIG_LSB+:SIG_W]),
      .cmp_main_ckpt      (main_delayed[CKPT_LSB+:CKPT_W]),
      .cmp_check_ckpt     (check_out[CKPT_LSB+:CKPT_W]),
      .cmp_main_status    (main_delayed[STATUS_LSB+:STATUS_W]),
      .cmp_check_status   (check_out[STATUS_LSB+:STATUS_W]),
      .cmp_triple         (triple),
      .cmp_third_mask     (third_mask),
      .cmp_third_out      (third_bus),
      .cmp_check_out_d2   (check_d2_bus),
      .cmp_main_out_d4    (main_d4_bus),
      .cmp_selftest_period(selftest_period),
      .cmp_armed          (armed),
      .cmp_rail_a         (rail_a),
      .cmp_rail_b_n       (rail_b_n),
      .cmp_alarm          (alarm),
      .cmp_window_a       (window_a),
      .cmp_window_b       (window_b),
      .cmp_pair_fault     (pair_fault),
      .cmp_third_alarm    (third_alarm),
      .cmp_vote_main      (vote_main),
      .cmp_vote_check     (vote_check),
      .cmp_vote_split     (vote_split),
      .cmp_selftest_fault (selftest_fault),
      .cmp_selftest_busy  (selftest_busy),
      .cmp_selftest_status(selftest_status)
  );

endmodule
