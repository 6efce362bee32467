module cw_wdg_chk (
    clk,
    por_n,
    cfg_run,
    cfg_wdg_en,
    wdg_fault,
    wdg_safe
);

  input wire clk;
  input wire por_n;
  input wire cfg_run;
  input wire cfg_wdg_en;
  input wire wdg_fault;
  input wire wdg_safe;

  // verilog_format: off
  // the own safe-state path holds until power-on reset
  a_safe_sticky :
  assert property (@(posedge clk) disable iff (!por_n) wdg_safe |=> wdg_safe);

  a_fault_once :
  assert property (@(posedge clk) disable iff (!por_n) wdg_fault |-> (wdg_safe && !$past(wdg_safe)));

  // no expiry before the window opens at run
  a_fault_running :
  assert property (@(posedge clk) disable iff (!por_n) wdg_fault |-> $past(cfg_run && cfg_wdg_en));
  // verilog_format: on

endmodule
