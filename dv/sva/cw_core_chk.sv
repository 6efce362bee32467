module cw_core_chk (
    input logic clk,
    input logic core_clk,
    input logic rst_n,
    input logic cfg_split,
    input logic [63:0] cfg_hart_id,
    input logic exec_split,
    input logic exec_half,
    input logic [63:0] ex_agen,
    input logic ex_tcm,
    input logic ex_dev,
    input logic de_valid,
    input logic de_rs1_use,
    input logic de_rs2_use,
    input logic [4:0] de_rs1,
    input logic [4:0] de_rs2,
    input logic e_move,
    input logic em_valid,
    input logic em_rd_we,
    input logic em_late,
    input logic [4:0] em_rd,
    input logic mw_valid,
    input logic mw_rd_we,
    input logic mw_late,
    input logic [4:0] mw_rd,
    input logic w_rf_write,
    input logic ctl_freeze,
    input logic ctl_tap,
    input logic ctl_halt,
    input logic ctl_flush,
    input logic ctl_input_hold,
    input logic replay_active,
    input logic imem_req_valid,
    input logic [31:0] imem_req_addr,
    input logic imem_req_ready,
    input logic dmem_req_valid,
    input logic [31:0] dmem_req_addr,
    input logic [1:0] dmem_req_size,
    input logic dmem_req_write,
    input logic [3:0] dmem_req_amo,
    input logic [63:0] dmem_req_wdata,
    input logic dmem_req_ready,
    input logic dev_req_valid,
    input logic [31:0] dev_req_addr,
    input logic [1:0] dev_req_size,
    input logic dev_req_write,
    input logic [63:0] dev_req_wdata,
    input logic dev_req_priv,
    input logic dev_rsp_valid,
    input logic ckpt_req,
    input logic ckpt_hold,
    input logic ckpt_tap_valid,
    input logic [27*64-1:0] ckpt_tap_data,
    input logic restore_valid,
    input logic ret_valid,
    input logic [63:0] ret_pc,
    input logic [31:0] ret_insn,
    input logic [63:0] ret_step,
    input logic [4:0] ret_rd,
    input logic ret_rd_we,
    input logic [63:0] ret_rd_data,
    input logic ret_input_read,
    input logic [1:0] ret_trap_kind,
    input logic [3:0] ret_trap_cause,
    input logic [63:0] ret_trap_tval,
    input logic [63:0] sig_value,
    input logic [1:0] stat_priv,
    input logic stat_debug_mode,
    input logic stat_wfi,
    input logic stat_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] KIND_NONE = 2'd0;
  localparam logic [1:0] KIND_EXCEPTION = 2'd1;
  localparam logic [1:0] KIND_INTERRUPT = 2'd2;
  localparam logic [1:0] KIND_DEBUG = 2'd3;
  localparam logic [3:0] CAUSE_HALTREQ = 4'd3;

  localparam FREEZE_W = 4;
  localparam logic [FREEZE_W-1:0] FREEZE_BEFORE_TAP = FREEZE_W'(CW_CKPT_FREEZE_MAX - 1);

  // the core's own rules are sampled on the edges the core sees, so a freeze hides from them
  default clocking cb @(posedge core_clk);
  endclocking
  default disable iff (!rst_n || ctl_flush);

  // bit n is set once the sample n edges back lies in the last reset or after it. a $past
  // deeper than one edge is qualified by its bit, so that a sample from before a one-cycle
  // reset reads as zero, as after a longer reset.
  localparam HISTORY = 3;
  logic [HISTORY:1] history_q;

  always_ff @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= HISTORY'(1);
    end else begin
      history_q <= {history_q[HISTORY-1:1], 1'b1};
    end
  end

  // request handshakes
  imem_stable_a :
  assert property (imem_req_valid && !imem_req_ready |=> imem_req_valid && $stable(imem_req_addr));

  dmem_stable_a :
  assert property (dmem_req_valid && !dmem_req_ready |=> dmem_req_valid && $stable(
      {dmem_req_addr, dmem_req_size, dmem_req_write, dmem_req_amo, dmem_req_wdata}
  ));

  dev_stable_a :
  assert property (dev_req_valid && !dev_rsp_valid |=> dev_req_valid && $stable(
      {dev_req_addr, dev_req_size, dev_req_write, dev_req_wdata, dev_req_priv}
  ));

  dmem_aligned_a :
  assert property (dmem_req_valid |-> (dmem_req_addr & ((32'd1 << dmem_req_size) - 32'd1)) == 32'd0);

  imem_aligned_a :
  assert property (imem_req_valid |-> imem_req_addr[2:0] == 3'd0);

  // zero when not valid
  imem_zero_a :
  assert property (!imem_req_valid |-> imem_req_addr == '0);

  dmem_zero_a :
  assert property (!dmem_req_valid |->
      {dmem_req_addr, dmem_req_size, dmem_req_write, dmem_req_amo, dmem_req_wdata} == '0);

  dev_zero_a :
  assert property (!dev_req_valid |->
      {dev_req_addr, dev_req_size, dev_req_write, dev_req_wdata, dev_req_priv} == '0);

  ret_zero_a :
  assert property (!ret_valid |-> {ret_pc, ret_insn, ret_step, ret_rd, ret_rd_we, ret_rd_data,
      ret_input_read, ret_trap_kind, ret_trap_cause, ret_trap_tval} == '0);

  ret_fields_a :
  assert property (ret_valid && ret_trap_kind != KIND_NONE |-> !ret_rd_we && !ret_input_read);

  tap_zero_a :
  assert property (!ckpt_tap_valid |-> ckpt_tap_data == '0);

  // checkpoint tap, whose rules say nothing in a cycle with a tap request
  tap_single_a :
  assert property (ckpt_tap_valid && !ctl_tap |=> !ckpt_tap_valid || ctl_tap);

  tap_held_a :
  assert property (ckpt_tap_valid && !ctl_tap |-> ckpt_hold);

  // trap entry rules, seen on the registered retire port one cycle after entry
  no_trap_in_freeze_a :
  assert property (ret_valid && ret_trap_kind != KIND_NONE |-> !$past(ckpt_hold));

  no_async_during_device_a :
  assert property (ret_valid && ret_trap_kind != KIND_NONE && ret_trap_kind != KIND_EXCEPTION |->
      !$past(
      dev_req_valid
  ));

  // input hold: a held read waits in writeback, and no live trap is chosen in memory
  input_hold_read_a :
  assert property (ret_valid && ret_input_read |-> !$past(ctl_input_hold));

  input_hold_trap_a :
  assert property (ret_valid && (ret_trap_kind == KIND_INTERRUPT || ret_trap_kind == KIND_DEBUG) &&
      history_q[2] && !$past(
      replay_active, 2
  ) |-> !$past(
      ctl_input_hold, 2
  ));

  // replay log events: no event in the refill after a trap entry, nothing retired in the tap
  // cycle
  logic ret_trap;
  logic ret_event;

  assign ret_trap = ret_valid && (ret_trap_kind == KIND_INTERRUPT ||
      (ret_trap_kind == KIND_DEBUG && ret_trap_cause == CAUSE_HALTREQ));
  assign ret_event = ret_trap || (ret_valid && ret_input_read && ret_trap_kind == KIND_NONE);

  trap_refill_a :
  assert property (ret_event |-> !$past(
      ret_trap, 1
  ) && !(history_q[2] && $past(
      ret_trap, 2
  )) && !(history_q[3] && $past(
      ret_trap, 3
  )));

  tap_quiet_a :
  assert property (ckpt_tap_valid && !ctl_tap |-> !ret_valid);

  // a trap is entered in memory only outside a request and a freeze, tap cycle included, and
  // shows two cycles later
  trap_outside_freeze_a :
  assert property (ret_trap && history_q[2] |-> !$past(ckpt_req, 2) && !$past(ckpt_hold, 2));

  // input reads, live or replayed, at most one in three cycles
  logic ret_read;

  assign ret_read = ret_valid && ret_input_read && ret_trap_kind == KIND_NONE;

  read_spacing_a :
  assert property (ret_read |-> !$past(ret_read, 1) && !(history_q[2] && $past(ret_read, 2)));

  // freeze limit, from the first held cycle to the tap, so at most seven held cycles come before
  // the tap. a request in the tap cycle starts a new freeze in the next cycle.
  logic [FREEZE_W-1:0] freeze_count_q;
  logic frozen;

  assign frozen = ckpt_hold && !ckpt_tap_valid;

  always_ff @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_count_q <= '0;
    end else if (ctl_flush || !frozen) begin
      freeze_count_q <= '0;
    end else if (freeze_count_q != FREEZE_BEFORE_TAP) begin
      freeze_count_q <= freeze_count_q + 1'b1;
    end
  end

  freeze_limit_a :
  assert property (frozen |-> freeze_count_q < FREEZE_BEFORE_TAP);

  // closest legal spacing
  c_read_spacing_least :
  cover property (ret_read && history_q[3] && $past(ret_read, 3));

  // freeze: the outputs of the frozen cycle stay, and a tap request is served in any cycle
  freeze_outputs_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_freeze |=> $stable(
      {
        imem_req_valid,
        imem_req_addr,
        dmem_req_valid,
        dmem_req_addr,
        dmem_req_size,
        dmem_req_write,
        dmem_req_amo,
        dmem_req_wdata,
        dev_req_valid,
        dev_req_addr,
        dev_req_size,
        dev_req_write,
        dev_req_wdata,
        dev_req_priv,
        ckpt_hold,
        ret_valid,
        ret_pc,
        ret_insn,
        ret_step,
        ret_rd,
        ret_rd_we,
        ret_rd_data,
        ret_input_read,
        ret_trap_kind,
        ret_trap_cause,
        ret_trap_tval,
        sig_value,
        stat_priv,
        stat_debug_mode,
        stat_wfi,
        stat_idle
      }
  ));

  freeze_tap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_freeze && ctl_tap ##1 ctl_tap |-> $stable(
      ckpt_tap_data
  ));

  tap_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_tap |-> ckpt_tap_valid);

  c_freeze_tap :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_freeze && ctl_tap && !ckpt_hold);

  // the access check in execute reads a copy of the split mode inputs taken one cycle late
  split_copy_a :
  assert property (de_valid |-> exec_split == cfg_split && exec_half == cfg_hart_id[0]);

  c_split_copy :
  cover property (de_valid && exec_split);

  // execute finds the region without the adder's sum
  region_tcm_a :
  assert property (ex_tcm == (ex_agen[63:17] == 47'(CW_ITCM_BASE[31:17])));

  region_dev_a :
  assert property (ex_dev == (!ex_tcm && ex_agen[63:32] == '0));

  // the writeback bypass does not wait for a late result, so an operand taken from it leaves
  // execute only in the cycle the result is written
  logic late_rs1;
  logic late_rs2;

  assign late_rs1 = de_rs1_use && de_rs1 != 5'd0 && mw_valid && mw_rd_we && mw_late &&
      mw_rd == de_rs1 && !(em_valid && em_rd_we && !em_late && em_rd == de_rs1);
  assign late_rs2 = de_rs2_use && de_rs2 != 5'd0 && mw_valid && mw_rd_we && mw_late &&
      mw_rd == de_rs2 && !(em_valid && em_rd_we && !em_late && em_rd == de_rs2);

  late_bypass_a :
  assert property (e_move && (late_rs1 || late_rs2) |-> w_rf_write);

  c_late_bypass :
  cover property (e_move && (late_rs1 || late_rs2));

  // restore
  restore_halted_a :
  assert property (restore_valid |-> ctl_halt);

  // earliest trap entry after a tap, in the release cycle
  c_trap_after_tap :
  cover property (ret_trap && history_q[3] && $past(ckpt_tap_valid, 3) && !$past(ckpt_hold, 2));

endmodule

bind cw_core cw_core_chk u_cw_core_chk (
    .*,
    .exec_split(u_exec.split_q),
    .exec_half (u_exec.half_q)
);
