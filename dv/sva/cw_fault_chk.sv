module cw_fault_chk (
    clk,
    por_n,
    src_fault,
    flt_status,
    flt_first,
    safe_state,
    err_pin
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_fault.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire por_n;
  input wire [CW_FAULT_SRC_W-1:0] src_fault;
  input wire [CW_FAULT_SRC_W-1:0] flt_status;
  input wire [CW_FAULT_SRC_W-1:0] flt_first;
  input wire safe_state;
  input wire err_pin;

  // verilog_format: off
  // the safe state and the first fatal source hold until power-on reset
  a_safe_sticky :
  assert property (@(posedge clk) disable iff (!por_n) safe_state |=> safe_state);

  a_first_stable :
  assert property (@(posedge clk) disable iff (!por_n) safe_state |=> $stable(flt_first));

  a_first_with_safe :
  assert property (@(posedge clk) disable iff (!por_n) (flt_first != 0) |-> safe_state);

  // every reported source reaches the status
  a_source_sticks :
  assert property (@(posedge clk) disable iff (!por_n)
      (src_fault != 0) |=> ((flt_status & $past(src_fault)) == $past(src_fault)));

  // an escalation cause is reported with the escalation itself
  a_cause_escalates :
  assert property (@(posedge clk) disable iff (!por_n)
      (src_fault[CW_FAULT_RB_WINDOW] || src_fault[CW_FAULT_RB_LIMIT] ||
       src_fault[CW_FAULT_RB_MISMATCH]) |=> flt_status[CW_FAULT_ESCALATED] && safe_state);

  // a failed island stops its error pin low
  a_pin_stopped :
  assert property (@(posedge clk) disable iff (!por_n) safe_state |=> !err_pin);
  // verilog_format: on

endmodule
