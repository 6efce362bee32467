`timescale 1ns / 1ps

module tb_ckpt;

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  localparam CFG_W = 32;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg rst_n;

  // inputs
  reg cfg_active;
  reg [CFG_W-1:0] cfg_interval;
  reg [CW_ADDR_W-1:0] cfg_boot_addr;
  reg alarm;
  reg gate_ckpt_req;
  reg undo_high;
  reg replay_high;
  reg horizon_req;
  reg core_hold;
  reg core_tap_valid;
  reg [CW_TAP_W-1:0] core_tap_data;
  reg gate_ckpt_wait;
  reg vfy_valid;
  reg vfy_trap;
  reg [CW_REG_IDX_W-1:0] vfy_rd;
  reg vfy_rd_we;
  reg [CW_XLEN-1:0] vfy_rd_data;
  reg [CW_UNDO_POS_W-1:0] undo_head;
  reg [CW_REPLAY_POS_W-1:0] replay_vpos;
  reg rb_start;
  reg [CW_ARCH_IDX_W-1:0] rst_index;
  reg rb_restore_done;

  // outputs
  wire core_ckpt_req;
  wire valid_pulse;
  wire [CW_STEP_W-1:0] valid_step;
  wire [CW_UNDO_POS_W-1:0] valid_undo;
  wire [CW_REPLAY_POS_W-1:0] valid_replay;
  wire gate_ckpt_done;
  wire [CW_CKPT_TAG_W-1:0] gate_ckpt_tag;
  wire [CW_STEP_W-1:0] target_step;
  wire [CW_CKPT_TAG_W-1:0] target_serial;
  wire [CW_UNDO_POS_W-1:0] target_undo;
  wire [CW_REPLAY_POS_W-1:0] target_replay;
  wire [CW_RESTORE_CODE_W-1:0] rst_code;
  wire stat_ckpt_valid;
  wire stat_ckpt_hold;

  cw_ckpt u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_active(cfg_active),
      .cfg_interval(cfg_interval),
      .cfg_boot_addr(cfg_boot_addr),
      .alarm(alarm),
      .gate_ckpt_req(gate_ckpt_req),
      .undo_high(undo_high),
      .replay_high(replay_high),
      .horizon_req(horizon_req),
      .core_hold(core_hold),
      .core_tap_valid(core_tap_valid),
      .core_tap_data(core_tap_data),
      .gate_ckpt_wait(gate_ckpt_wait),
      .vfy_valid(vfy_valid),
      .vfy_trap(vfy_trap),
      .vfy_rd(vfy_rd),
      .vfy_rd_we(vfy_rd_we),
      .vfy_rd_data(vfy_rd_data),
      .undo_head(undo_head),
      .replay_vpos(replay_vpos),
      .rb_start(rb_start),
      .rst_index(rst_index),
      .rb_restore_done(rb_restore_done),
      .core_ckpt_req(core_ckpt_req),
      .valid_pulse(valid_pulse),
      .valid_step(valid_step),
      .valid_undo(valid_undo),
      .valid_replay(valid_replay),
      .gate_ckpt_done(gate_ckpt_done),
      .gate_ckpt_tag(gate_ckpt_tag),
      .target_step(target_step),
      .target_serial(target_serial),
      .target_undo(target_undo),
      .target_replay(target_replay),
      .rst_code(rst_code),
      .stat_ckpt_valid(stat_ckpt_valid),
      .stat_ckpt_hold(stat_ckpt_hold)
  );

  // every output, the restore word of register index zero included
  wire [CW_STEP_W+CW_UNDO_POS_W+CW_REPLAY_POS_W+CW_CKPT_TAG_W+CW_STEP_W+CW_CKPT_TAG_W+CW_UNDO_POS_W+CW_REPLAY_POS_W+CW_RESTORE_CODE_W+5-1:0] control = {
    core_ckpt_req,
    valid_pulse,
    valid_step,
    valid_undo,
    valid_replay,
    gate_ckpt_done,
    gate_ckpt_tag,
    target_step,
    target_serial,
    target_undo,
    target_replay,
    rst_code,
    stat_ckpt_valid,
    stat_ckpt_hold
  };

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      cfg_active = value;
      cfg_interval = {CFG_W{value}};
      cfg_boot_addr = {CW_ADDR_W{value}};
      alarm = value;
      gate_ckpt_req = value;
      undo_high = value;
      replay_high = value;
      horizon_req = value;
      core_hold = value;
      core_tap_valid = value;
      core_tap_data = {CW_TAP_W{value}};
      gate_ckpt_wait = value;
      vfy_valid = value;
      vfy_trap = value;
      vfy_rd = {CW_REG_IDX_W{value}};
      vfy_rd_we = value;
      vfy_rd_data = {CW_XLEN{value}};
      undo_head = {CW_UNDO_POS_W{value}};
      replay_vpos = {CW_REPLAY_POS_W{value}};
      rb_start = value;
      rst_index = {CW_ARCH_IDX_W{value}};
      rb_restore_done = value;
    end
  endtask

  integer cycle;
  integer errors;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^control === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d control outputs unknown: %b", phase, cycle, control);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop starts at x and every input is x until reset is asserted. The
  // inputs take their idle values one cycle before the release.
  initial begin
    errors = 0;
    clk = 1'b0;
    rst_n = 1'bx;
    set_inputs(1'bx);
    repeat (2) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-xstart: control outputs known before reset, the netlist did not start from x");
      errors = errors + 1;
    end

    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES - 1) begin
        set_inputs(1'b0);
        cfg_active = 1'b1;
        cfg_interval = 32'd256;
        cfg_boot_addr = 32'h8000_0000;
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display("gate-xstart: cw_ckpt PASS, every control output known for %0d cycles after reset",
               RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_ckpt FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
