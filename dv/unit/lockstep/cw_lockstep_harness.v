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
    selftest_status
);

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

  wire [TOTAL_W-1:0] main_delayed;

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
      .STATUS_W(STATUS_W)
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
      .cmp_selftest_period(selftest_period),
      .cmp_armed          (armed),
      .cmp_rail_a         (rail_a),
      .cmp_rail_b_n       (rail_b_n),
      .cmp_alarm          (alarm),
      .cmp_window_a       (window_a),
      .cmp_window_b       (window_b),
      .cmp_pair_fault     (pair_fault),
      .cmp_selftest_fault (selftest_fault),
      .cmp_selftest_busy  (selftest_busy),
      .cmp_selftest_status(selftest_status)
  );

endmodule
