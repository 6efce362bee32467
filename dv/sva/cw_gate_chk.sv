module cw_gate_chk (
    clk,
    rst_n,
    cfg_split,
    cmp_armed,
    cmp_alarm,
    gate_drop,
    dev_req_valid,
    dev_req_addr,
    dev_req_size,
    dev_req_write,
    dev_req_wdata,
    dev_req_priv,
    dev_rsp_valid,
    gate_ckpt_done,
    gate_wait_split,
    gate_wait_due,
    gate_ckpt_taken,
    gate_rsp_busy,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    mst_req_valid,
    mst_req_ready,
    mst_req_blocked,
    mst_req_addr,
    mst_req_size,
    mst_req_write,
    mst_req_wdata,
    mst_req_priv,
    mst_rsp_valid,
    bus_stale_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_W = 4;

  input wire clk;
  input wire rst_n;
  input wire cfg_split;
  input wire cmp_armed;
  input wire cmp_alarm;
  input wire gate_drop;
  input wire dev_req_valid;
  input wire [CW_ADDR_W-1:0] dev_req_addr;
  input wire [CW_SIZE_W-1:0] dev_req_size;
  input wire dev_req_write;
  input wire [CW_XLEN-1:0] dev_req_wdata;
  input wire dev_req_priv;
  input wire dev_rsp_valid;
  input wire gate_ckpt_done;
  input wire gate_wait_split;
  input wire gate_wait_due;
  input wire gate_ckpt_taken;
  input wire gate_rsp_busy;
  input wire reg_req_valid;
  input wire reg_req_ready;
  input wire [CW_REG_OFFSET_W-1:0] reg_req_addr;
  input wire reg_req_write;
  input wire [31:0] reg_req_wdata;
  input wire reg_rsp_valid;
  input wire mst_req_valid;
  input wire mst_req_ready;
  input wire mst_req_blocked;
  input wire [CW_ADDR_W-1:0] mst_req_addr;
  input wire [CW_SIZE_W-1:0] mst_req_size;
  input wire mst_req_write;
  input wire [CW_XLEN-1:0] mst_req_wdata;
  input wire mst_req_priv;
  input wire mst_rsp_valid;
  input wire bus_stale_q;

  // age of the presented request and whether its own compare passed
  reg [AGE_W-1:0] chk_age_q;
  reg chk_pass_q;
  reg chk_alarm_q;
  reg chk_reg_hold_q;
  reg chk_mst_hold_q;
  reg chk_mst_refused_q;
  reg chk_reg_open_q;
  reg chk_mst_open_q;
  reg [CW_ADDR_W+CW_SIZE_W+CW_XLEN+1:0] chk_held_q;

  // each history term is a register cleared by the reset, because a reset pulse that no clock
  // edge samples would leave $past and |=> looking at the cycle before the clear
  reg [CW_ADDR_W+CW_SIZE_W+CW_XLEN+1:0] chk_held_last_q;
  reg chk_commit_ok_q;
  reg chk_req_last_q;
  reg chk_rsp_last_q;
  reg [CW_REG_OFFSET_W+32:0] chk_reg_payload_q;
  reg [CW_ADDR_W+CW_SIZE_W+CW_XLEN+1:0] chk_mst_payload_q;

  wire chk_first = dev_req_valid && (chk_age_q == {AGE_W{1'b0}});
  wire chk_alarm_now = chk_alarm_q || cmp_alarm;
  wire chk_compared = (chk_age_q >= CW_ALARM_LATENCY) && cmp_armed && !chk_alarm_now;
  wire chk_pass_now = chk_pass_q || chk_compared;
  // response wait as the parent completes it from the gate's terms
  wire chk_rsp_wait = dev_req_valid && (gate_rsp_busy ||
      ((gate_wait_split || (gate_wait_due && cmp_armed)) &&
      !(gate_drop || (!cfg_split && cmp_alarm)) && (gate_ckpt_taken || gate_ckpt_done)));
  wire [CW_ADDR_W+CW_SIZE_W+CW_XLEN+1:0] chk_dev_payload = {
    dev_req_addr, dev_req_size, dev_req_write, dev_req_wdata, dev_req_priv
  };
  wire [CW_REG_OFFSET_W+32:0] chk_reg_payload = {reg_req_addr, reg_req_write, reg_req_wdata};
  wire [CW_ADDR_W+CW_SIZE_W+CW_XLEN+1:0] chk_mst_payload = {
    mst_req_addr, mst_req_size, mst_req_write, mst_req_wdata, mst_req_priv
  };
  wire [CW_REG_OFFSET_W+32:0] chk_held_reg_last = {
    chk_held_last_q[CW_SIZE_W+CW_XLEN+2+:CW_REG_OFFSET_W],
    chk_held_last_q[CW_XLEN+1],
    chk_held_last_q[32:1]
  };
  wire chk_reg_issue = reg_req_valid && !chk_reg_hold_q;
  wire chk_mst_issue = mst_req_valid && !chk_mst_hold_q;
  // a request that the master refuses is withdrawn, outside the safe state
  wire chk_mst_refused = mst_req_valid && !mst_req_ready && mst_req_blocked && !gate_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age_q <= {AGE_W{1'b0}};
      chk_pass_q <= 1'b0;
      chk_alarm_q <= 1'b0;
      chk_reg_hold_q <= 1'b0;
      chk_mst_hold_q <= 1'b0;
      chk_mst_refused_q <= 1'b0;
      chk_reg_open_q <= 1'b0;
      chk_mst_open_q <= 1'b0;
      chk_held_q <= {(CW_ADDR_W + CW_SIZE_W + CW_XLEN + 2) {1'b0}};
      chk_held_last_q <= {(CW_ADDR_W + CW_SIZE_W + CW_XLEN + 2) {1'b0}};
      chk_commit_ok_q <= 1'b0;
      chk_req_last_q <= 1'b0;
      chk_rsp_last_q <= 1'b0;
      chk_reg_payload_q <= {(CW_REG_OFFSET_W + 33) {1'b0}};
      chk_mst_payload_q <= {(CW_ADDR_W + CW_SIZE_W + CW_XLEN + 2) {1'b0}};
    end else begin
      chk_held_last_q <= chk_held_q;
      chk_commit_ok_q <= dev_req_valid && (cfg_split || (chk_pass_now && !chk_alarm_now));
      chk_req_last_q <= dev_req_valid;
      chk_rsp_last_q <= dev_rsp_valid;
      chk_reg_payload_q <= chk_reg_payload;
      chk_mst_payload_q <= chk_mst_payload;
      if (chk_first) begin
        chk_held_q <= chk_dev_payload;
      end
      if (!dev_req_valid || dev_rsp_valid) begin
        chk_age_q   <= {AGE_W{1'b0}};
        chk_pass_q  <= 1'b0;
        chk_alarm_q <= 1'b0;
      end else begin
        chk_alarm_q <= chk_alarm_now;
        if (chk_age_q != {AGE_W{1'b1}}) begin
          chk_age_q <= chk_age_q + 1'b1;
        end
        chk_pass_q <= chk_pass_now;
      end
      chk_reg_hold_q <= reg_req_valid && !reg_req_ready;
      chk_mst_hold_q <= mst_req_valid && !mst_req_ready && !chk_mst_refused;
      chk_mst_refused_q <= chk_mst_refused;
      if (chk_reg_issue) begin
        chk_reg_open_q <= 1'b1;
      end else if (reg_rsp_valid) begin
        chk_reg_open_q <= 1'b0;
      end
      if (chk_mst_issue && !chk_mst_refused) begin
        chk_mst_open_q <= 1'b1;
      end else if (mst_rsp_valid || chk_mst_refused) begin
        chk_mst_open_q <= 1'b0;
      end
    end
  end

  // verilog_format: off
  // what leaves is the payload presented first, whatever the core drives later
  a_reg_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_reg_issue |-> (chk_reg_payload == chk_held_reg_last));

  a_mst_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_mst_issue |-> (chk_mst_payload == chk_held_last_q));

  // nothing leaves before its compare passed
  a_reg_compared :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reg_issue |-> chk_commit_ok_q);

  a_mst_compared :
  assert property (@(posedge clk) disable iff (!rst_n) chk_mst_issue |-> chk_commit_ok_q);

  // never during reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> (!reg_req_valid && !mst_req_valid && !dev_rsp_valid));

  // valid held and payload stable until accepted
  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_reg_hold_q |-> (reg_req_valid && (chk_reg_payload == chk_reg_payload_q)));

  a_mst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_mst_hold_q |-> (mst_req_valid && (chk_mst_payload == chk_mst_payload_q)));

  a_mst_refused :
  assert property (@(posedge clk) disable iff (!rst_n) chk_mst_refused_q |-> !mst_req_valid);

  // one access outstanding, a timed-out axi access may still drain beside a register access
  a_one_reg :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_reg_issue |-> (!chk_reg_open_q && (!chk_mst_open_q || bus_stale_q)));

  a_one_mst :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_mst_issue |-> (!chk_mst_open_q && !chk_reg_open_q));

  // one response per presented request, a flush may withdraw the request in the response cycle
  a_rsp_presented :
  assert property (@(posedge clk) disable iff (!rst_n) dev_rsp_valid |-> chk_req_last_q);

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rsp_last_q |-> !dev_rsp_valid);

  a_rsp_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_rsp_valid |-> (cfg_split || chk_pass_q));

  // the response wait belongs to a presented access whose compare has passed
  a_wait_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rsp_wait |-> (dev_req_valid && !dev_rsp_valid && !chk_first));

  a_wait_compared :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rsp_wait |-> (cfg_split || chk_pass_now));
  // verilog_format: on

endmodule
