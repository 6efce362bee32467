`timescale 1ns / 1ps

module tb_replay_log;

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  localparam POS_W = CW_REPLAY_POS_W;
  localparam HALF_PERIOD = 1.3;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 64;

  reg clk;
  reg rst_n;

  // inputs
  reg cfg_active;
  reg ret_valid;
  reg [CW_STEP_W-1:0] ret_step;
  reg ret_input_read;
  reg [CW_TRAP_KIND_W-1:0] ret_trap_kind;
  reg [CW_CAUSE_W-1:0] ret_trap_cause;
  reg rb_start;
  reg vfy_valid;
  reg [CW_STEP_W-1:0] vfy_step;
  reg [CW_INSN_W-1:0] vfy_insn;
  reg vfy_input_read;
  reg [CW_TRAP_KIND_W-1:0] vfy_trap_kind;
  reg [CW_CAUSE_W-1:0] vfy_trap_cause;
  reg [CW_XLEN-1:0] vfy_rd_data;
  reg free_valid;
  reg [POS_W-1:0] free_pos;
  reg replay_start;
  reg replay_stop;
  reg [POS_W-1:0] replay_from;
  reg [CW_STEP_W-1:0] replay_step;
  reg [CW_STEP_W-1:0] replay_horizon;

  // outputs
  wire high;
  wire full;
  wire [POS_W-1:0] vpos;
  wire replay_active;
  wire event_valid;
  wire [CW_STEP_W-1:0] event_step;
  wire [CW_REPLAY_KIND_W-1:0] event_kind;
  wire [CW_CAUSE_W-1:0] event_cause;
  wire read_valid;
  wire [CW_XLEN-1:0] read_value;
  wire replay_end;
  wire mismatch;
  wire err_corr;
  wire err_uncorr;

  cw_replay_log u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_active(cfg_active),
      .ret_valid(ret_valid),
      .ret_step(ret_step),
      .ret_input_read(ret_input_read),
      .ret_trap_kind(ret_trap_kind),
      .ret_trap_cause(ret_trap_cause),
      .rb_start(rb_start),
      .vfy_valid(vfy_valid),
      .vfy_step(vfy_step),
      .vfy_insn(vfy_insn),
      .vfy_input_read(vfy_input_read),
      .vfy_trap_kind(vfy_trap_kind),
      .vfy_trap_cause(vfy_trap_cause),
      .vfy_rd_data(vfy_rd_data),
      .free_valid(free_valid),
      .free_pos(free_pos),
      .replay_start(replay_start),
      .replay_stop(replay_stop),
      .replay_from(replay_from),
      .replay_step(replay_step),
      .replay_horizon(replay_horizon),
      .high(high),
      .full(full),
      .vpos(vpos),
      .replay_active(replay_active),
      .event_valid(event_valid),
      .event_step(event_step),
      .event_kind(event_kind),
      .event_cause(event_cause),
      .read_valid(read_valid),
      .read_value(read_value),
      .replay_end(replay_end),
      .mismatch(mismatch),
      .err_corr(err_corr),
      .err_uncorr(err_uncorr)
  );

  // control outputs and the verified log position
  wire [POS_W+9-1:0] control = {
    high,
    full,
    vpos,
    replay_active,
    event_valid,
    read_valid,
    replay_end,
    mismatch,
    err_corr,
    err_uncorr
  };

  // replayed entries come from the ram and are checked only while valid
  wire [CW_STEP_W+CW_REPLAY_KIND_W+CW_CAUSE_W-1:0] entry = {event_step, event_kind, event_cause};
  wire [CW_XLEN-1:0] read_data = read_value;

  always #(HALF_PERIOD) clk = !clk;

  task set_inputs;
    input value;
    begin
      cfg_active = value;
      ret_valid = value;
      ret_step = {CW_STEP_W{value}};
      ret_input_read = value;
      ret_trap_kind = {CW_TRAP_KIND_W{value}};
      ret_trap_cause = {CW_CAUSE_W{value}};
      rb_start = value;
      vfy_valid = value;
      vfy_step = {CW_STEP_W{value}};
      vfy_insn = {CW_INSN_W{value}};
      vfy_input_read = value;
      vfy_trap_kind = {CW_TRAP_KIND_W{value}};
      vfy_trap_cause = {CW_CAUSE_W{value}};
      vfy_rd_data = {CW_XLEN{value}};
      free_valid = value;
      free_pos = {POS_W{value}};
      replay_start = value;
      replay_stop = value;
      replay_from = {POS_W{value}};
      replay_step = {CW_STEP_W{value}};
      replay_horizon = {CW_STEP_W{value}};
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
      if (event_valid === 1'b1 && ^entry === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d entry unknown: %b", phase, cycle, entry);
        errors = errors + 1;
      end
      if (read_valid === 1'b1 && ^read_data === 1'bx) begin
        $display("gate-xstart: %0s cycle %0d read data unknown: %b", phase, cycle, read_data);
        errors = errors + 1;
      end
    end
  endtask

  // Every flop and ram word starts at x and every input is x until reset is
  // asserted. The inputs take their idle values one cycle before the release.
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
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end

    if (errors == 0) begin
      $display(
          "gate-xstart: cw_replay_log PASS, every control output known for %0d cycles after reset",
          RUN_CYCLES);
    end else begin
      $display("gate-xstart: cw_replay_log FAIL, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
