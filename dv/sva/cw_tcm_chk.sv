module cw_tcm_chk (
    clk,
    rst_n,
    cfg_split,
    quiesce,
    init_done,
    fetch_req_valid,
    fetch_req_addr,
    fetch_req_ready,
    fetch_rsp_valid,
    fetch1_req_valid,
    fetch1_req_addr,
    fetch1_req_ready,
    fetch1_rsp_valid,
    data_req_valid,
    data_req_addr,
    data_req_size,
    data_req_write,
    data_req_amo,
    data_req_wdata,
    data_req_ready,
    data_rsp_valid,
    data1_req_valid,
    data1_req_addr,
    data1_req_size,
    data1_req_write,
    data1_req_amo,
    data1_req_wdata,
    data1_req_ready,
    data1_rsp_valid,
    data1_rsp_err,
    undo_valid,
    undo_ready,
    unwind_valid,
    unwind_addr,
    unwind_data,
    unwind_ready,
    win_req_valid,
    win_req_write,
    win_req_addr,
    win_req_wdata,
    win_req_strb,
    win_req_inject,
    win_req_ready,
    win_rsp_valid,
    err_uncorr,
    bank_sel,
    data0_refuse,
    data1_refuse,
    fetch0_refuse,
    fetch1_refuse
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_split;
  input wire quiesce;
  input wire init_done;
  input wire fetch_req_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] fetch_req_addr;
  input wire fetch_req_ready;
  input wire fetch_rsp_valid;
  input wire fetch1_req_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] fetch1_req_addr;
  input wire fetch1_req_ready;
  input wire fetch1_rsp_valid;
  input wire data_req_valid;
  input wire [CW_TCM_OFFSET_W-1:0] data_req_addr;
  input wire [CW_SIZE_W-1:0] data_req_size;
  input wire data_req_write;
  input wire [CW_AMO_OP_W-1:0] data_req_amo;
  input wire [CW_TCM_DATA_W-1:0] data_req_wdata;
  input wire data_req_ready;
  input wire data_rsp_valid;
  input wire data1_req_valid;
  input wire [CW_TCM_OFFSET_W-1:0] data1_req_addr;
  input wire [CW_SIZE_W-1:0] data1_req_size;
  input wire data1_req_write;
  input wire [CW_AMO_OP_W-1:0] data1_req_amo;
  input wire [CW_TCM_DATA_W-1:0] data1_req_wdata;
  input wire data1_req_ready;
  input wire data1_rsp_valid;
  input wire data1_rsp_err;
  input wire undo_valid;
  input wire undo_ready;
  input wire unwind_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  input wire [CW_TCM_DATA_W-1:0] unwind_data;
  input wire unwind_ready;
  input wire win_req_valid;
  input wire win_req_write;
  input wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  input wire [CW_TCM_WIN_DATA_W-1:0] win_req_wdata;
  input wire [CW_TCM_WIN_STRB_W-1:0] win_req_strb;
  input wire [CW_TCM_INJECT_W-1:0] win_req_inject;
  input wire win_req_ready;
  input wire win_rsp_valid;
  input wire [CW_TCM_SRCS-1:0] err_uncorr;
  input wire [CW_TCM_BANKS*CW_TCM_ACCS-1:0] bank_sel;
  input wire data0_refuse;
  input wire data1_refuse;
  input wire fetch0_refuse;
  input wire fetch1_refuse;

  wire data_accept = data_req_valid & data_req_ready;
  wire data_rmw = data_req_write | (data_req_amo != CW_AMO_NONE);
  wire data_returns = ~data_req_write | (data_req_amo != CW_AMO_NONE);
  wire data_store = data_accept & data_rmw & ~data0_refuse;
  wire data1_accept = data1_req_valid & data1_req_ready;
  wire data1_returns = ~data1_req_write | (data1_req_amo != CW_AMO_NONE);
  wire fetch_accept = fetch_req_valid & fetch_req_ready;
  wire fetch1_accept = fetch1_req_valid & fetch1_req_ready;
  wire win_accept = win_req_valid & win_req_ready;
  wire [CW_TCM_OFFSET_W+CW_SIZE_W+1+CW_AMO_OP_W+CW_TCM_DATA_W-1:0] data_req_fields = {
    data_req_addr, data_req_size, data_req_write, data_req_amo, data_req_wdata
  };
  wire [CW_TCM_OFFSET_W+CW_SIZE_W+1+CW_AMO_OP_W+CW_TCM_DATA_W-1:0] data1_req_fields = {
    data1_req_addr, data1_req_size, data1_req_write, data1_req_amo, data1_req_wdata
  };
  wire [1+CW_TCM_WIN_ADDR_W+CW_TCM_WIN_DATA_W+CW_TCM_WIN_STRB_W+CW_TCM_INJECT_W-1:0] win_req_fields = {
    win_req_write, win_req_addr, win_req_wdata, win_req_strb, win_req_inject
  };
  wire [CW_TCM_WORD_ADDR_W+CW_TCM_DATA_W-1:0] unwind_fields = {unwind_addr, unwind_data};

  property held_until_accepted(valid, ready, fields);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        fields
    );
  endproperty

  property follows_by_two(cause, effect);
    @(posedge clk) disable iff (!rst_n) cause |-> ##2 effect;
  endproperty

  // requests hold until accepted
  assert property (held_until_accepted(data_req_valid, data_req_ready, data_req_fields));
  assert property (held_until_accepted(data1_req_valid, data1_req_ready, data1_req_fields));
  assert property (held_until_accepted(fetch_req_valid, fetch_req_ready, fetch_req_addr));
  assert property (held_until_accepted(fetch1_req_valid, fetch1_req_ready, fetch1_req_addr));
  assert property (held_until_accepted(win_req_valid, win_req_ready, win_req_fields));
  assert property (held_until_accepted(unwind_valid, unwind_ready, unwind_fields));

  // responses exactly two cycles after acceptance
  assert property (follows_by_two(data_accept && data_returns, data_rsp_valid));
  assert property (follows_by_two(!(data_accept && data_returns), !data_rsp_valid));
  assert property (follows_by_two(data1_accept && data1_returns, data1_rsp_valid));
  assert property (follows_by_two(!(data1_accept && data1_returns), !data1_rsp_valid));
  assert property (follows_by_two(fetch_accept, fetch_rsp_valid));
  assert property (follows_by_two(!fetch_accept, !fetch_rsp_valid));
  assert property (follows_by_two(fetch1_accept, fetch1_rsp_valid));
  assert property (follows_by_two(!fetch1_accept, !fetch1_rsp_valid));
  assert property (follows_by_two(win_accept, win_rsp_valid));
  assert property (follows_by_two(!win_accept, !win_rsp_valid));

  // a refused access of port group 1 ends in an error
  assert property (follows_by_two(data1_accept && data1_returns && data1_refuse, data1_rsp_err));

  // stores wait for the undo log, and every one either is performed with an
  // undo entry or is reported as uncorrectable; port group 1 has no undo tap
  assert property (@(posedge clk) disable iff (!rst_n) data_store |-> undo_ready);
  assert property (follows_by_two(
      data_store,
      undo_valid != err_uncorr[CW_TCM_SRC_MERGE] || (cfg_split && err_uncorr[CW_TCM_SRC_MERGE])
  ));
  assert property (follows_by_two(!data_store, !undo_valid));

  // port group 1 is refused everywhere in lockstep
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_split |-> data1_refuse && fetch1_refuse);

  // nothing is accepted before initialization
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !data_req_ready && !data1_req_ready && !fetch_req_ready && !fetch1_req_ready &&
      !win_req_ready && !unwind_ready);

  // sampled values before the first edge are the random start state
  reg chk_armed;
  initial chk_armed = 1'b0;
  always @(posedge clk) chk_armed <= 1'b1;

  wire [CW_TCM_BANKS-1:0] data_sel;
  wire [CW_TCM_BANKS-1:0] fetch_sel;
  wire [CW_TCM_BANKS-1:0] win_sel;
  wire [CW_TCM_BANKS-1:0] unwind_sel;
  wire data_taken = (data_accept && !data0_refuse) || (data1_accept && !data1_refuse);
  wire fetch_taken = (fetch_accept && !fetch0_refuse) || (fetch1_accept && !fetch1_refuse);
  wire [31:0] data_granted = 32'(data_accept && !data0_refuse) + 32'(data1_accept && !data1_refuse);
  wire [31:0] fetch_granted = 32'(fetch_accept && !fetch0_refuse) + 32'(fetch1_accept && !fetch1_refuse);

  // a port is granted a bank exactly when its handshake completes, and a refused request never is
  assert property (@(posedge clk) disable iff (!rst_n) (|data_sel) == data_taken);
  assert property (@(posedge clk) disable iff (!rst_n) (|fetch_sel) == fetch_taken);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(data_sel) == data_granted);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(fetch_sel) == fetch_granted);
  assert property (@(posedge clk) disable iff (!rst_n) (|win_sel) == win_accept);
  assert property (@(posedge clk) disable iff (!rst_n) (|unwind_sel) == (unwind_valid && unwind_ready));

  // in split mode the core ports keep to their own halves
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split && data_accept && !data0_refuse |-> !data_req_addr[CW_TCM_OFFSET_W-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split && data1_accept && !data1_refuse |-> data1_req_addr[CW_TCM_OFFSET_W-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split && fetch_accept && !fetch0_refuse |-> !fetch_req_addr[CW_TCM_WORD_ADDR_W-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_split && fetch1_accept && !fetch1_refuse |-> fetch1_req_addr[CW_TCM_WORD_ADDR_W-1]);

  genvar bank;
  generate
    for (bank = 0; bank < CW_TCM_BANKS; bank = bank + 1) begin : gen_bank
      wire [CW_TCM_ACCS-1:0] sel = bank_sel[bank*CW_TCM_ACCS+:CW_TCM_ACCS];

      assign data_sel[bank] = sel[CW_TCM_ACC_DATA];
      assign fetch_sel[bank] = sel[CW_TCM_ACC_FETCH];
      assign win_sel[bank] = sel[CW_TCM_ACC_WINDOW];
      assign unwind_sel[bank] = sel[CW_TCM_ACC_UNWIND];
      wire [CW_TCM_ACCS-1:0] sel_started = sel & ~(1 << CW_TCM_ACC_MERGE);

      // one access per bank and cycle
      assert property (@(posedge clk) disable iff (!chk_armed) $onehot0(sel));

      // nothing but a merge write already in its slot while quiescing, nothing in reset
      assert property (@(posedge clk) disable iff (!chk_armed) quiesce |-> sel_started == 0);
      assert property (@(posedge clk) disable iff (!chk_armed) !rst_n |-> sel == 0);
    end
  endgenerate

endmodule

bind cw_tcm cw_tcm_chk u_tcm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_split(tcm_split),
    .quiesce(quiesce),
    .init_done(init_done),
    .fetch_req_valid(fetch_req_valid),
    .fetch_req_addr(fetch_req_addr),
    .fetch_req_ready(fetch_req_ready),
    .fetch_rsp_valid(fetch_rsp_valid),
    .fetch1_req_valid(fetch1_req_valid),
    .fetch1_req_addr(fetch1_req_addr),
    .fetch1_req_ready(fetch1_req_ready),
    .fetch1_rsp_valid(fetch1_rsp_valid),
    .data_req_valid(data_req_valid),
    .data_req_addr(data_req_addr),
    .data_req_size(data_req_size),
    .data_req_write(data_req_write),
    .data_req_amo(data_req_amo),
    .data_req_wdata(data_req_wdata),
    .data_req_ready(data_req_ready),
    .data_rsp_valid(data_rsp_valid),
    .data1_req_valid(data1_req_valid),
    .data1_req_addr(data1_req_addr),
    .data1_req_size(data1_req_size),
    .data1_req_write(data1_req_write),
    .data1_req_amo(data1_req_amo),
    .data1_req_wdata(data1_req_wdata),
    .data1_req_ready(data1_req_ready),
    .data1_rsp_valid(data1_rsp_valid),
    .data1_rsp_err(data1_rsp_err),
    .undo_valid(undo_valid),
    .undo_ready(undo_ready),
    .unwind_valid(unwind_valid),
    .unwind_addr(unwind_addr),
    .unwind_data(unwind_data),
    .unwind_ready(unwind_ready),
    .win_req_valid(win_req_valid),
    .win_req_write(win_req_write),
    .win_req_addr(win_req_addr),
    .win_req_wdata(win_req_wdata),
    .win_req_strb(win_req_strb),
    .win_req_inject(win_req_inject),
    .win_req_ready(win_req_ready),
    .win_rsp_valid(win_rsp_valid),
    .err_uncorr(err_uncorr),
    .bank_sel(bank_sel),
    .data0_refuse(data0_refuse),
    .data1_refuse(data1_refuse),
    .fetch0_refuse(fetch0_refuse),
    .fetch1_refuse(fetch1_refuse)
);
