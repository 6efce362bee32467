module cw_apb_chk (
    clk,
    por_n,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_pslverr,
    cfg_run,
    stat_init_done,
    win_req_valid,
    win_req_ready,
    win_req_write,
    win_req_tcm,
    win_req_addr,
    win_req_wdata,
    win_req_strb,
    win_rsp_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire por_n;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CW_APB_ADDR_W-1:0] apb_paddr;
  input wire [CW_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire apb_pready;
  input wire apb_pslverr;
  input wire cfg_run;
  input wire stat_init_done;
  input wire win_req_valid;
  input wire win_req_ready;
  input wire win_req_write;
  input wire win_req_tcm;
  input wire [13:0] win_req_addr;
  input wire [31:0] win_req_wdata;
  input wire [3:0] win_req_strb;
  input wire win_rsp_valid;

  reg win_open_q;

  wire [CW_APB_ADDR_W+CW_APB_DATA_W+4:0] chk_apb_payload = {
    apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb
  };
  wire [51:0] chk_win_payload = {
    win_req_write, win_req_tcm, win_req_addr, win_req_wdata, win_req_strb
  };

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      win_open_q <= 1'b0;
    end else if (!rst_n) begin
      win_open_q <= 1'b0;
    end else if (win_req_valid && win_req_ready) begin
      win_open_q <= 1'b1;
    end else if (win_rsp_valid) begin
      win_open_q <= 1'b0;
    end
  end

  // verilog_format: off
  // requester side of apb
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!por_n)
      (apb_psel && !apb_penable) |=> (apb_psel && apb_penable));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!por_n)
      (apb_psel && apb_penable && !apb_pready) |=>
      (apb_psel && apb_penable && $stable(chk_apb_payload)));

  // completer side
  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!por_n) apb_pslverr |-> apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!por_n) apb_pready |-> (apb_psel && apb_penable));

  // window requests
  a_win_reset_quiet :
  assert property (@(posedge clk) disable iff (!por_n) !rst_n |-> !win_req_valid);

  a_win_hold :
  assert property (@(posedge clk) disable iff (!por_n || !rst_n)
      (win_req_valid && !win_req_ready) |=>
      (!rst_n || (win_req_valid && $stable(chk_win_payload))));

  a_win_write_boot_hold :
  assert property (@(posedge clk) disable iff (!por_n) $rose(
      win_req_valid && win_req_write
  ) |-> ($past(
      !cfg_run
  ) && $past(
      stat_init_done
  )));

  a_win_one :
  assert property (@(posedge clk) disable iff (!por_n) win_req_valid |-> !win_open_q);

  // a window read carries no strobes
  a_win_read_no_strobe :
  assert property (@(posedge clk) disable iff (!por_n)
      (win_req_valid && !win_req_write) |-> (win_req_strb == 4'b0000));
  // verilog_format: on

endmodule
