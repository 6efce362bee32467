module cw_tcm #(
    parameter TCM_ID = 0
) (
    clk,
    rst_n,
    por_rst_n,
    cfg_split,
    quiesce,
    init_done,
    fetch_req_valid,
    fetch_req_addr,
    fetch_req_ready,
    fetch_rsp_valid,
    fetch_rsp_data,
    fetch_rsp_err,
    fetch1_req_valid,
    fetch1_req_addr,
    fetch1_req_ready,
    fetch1_rsp_valid,
    fetch1_rsp_data,
    fetch1_rsp_err,
    data_req_valid,
    data_req_addr,
    data_req_size,
    data_req_write,
    data_req_amo,
    data_req_wdata,
    data_req_ready,
    data_rsp_valid,
    data_rsp_rdata,
    data_rsp_err,
    data1_req_valid,
    data1_req_addr,
    data1_req_size,
    data1_req_write,
    data1_req_amo,
    data1_req_wdata,
    data1_req_ready,
    data1_rsp_valid,
    data1_rsp_rdata,
    data1_rsp_err,
    undo_valid,
    undo_addr,
    undo_data,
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
    win_rsp_rdata,
    win_rsp_err,
    scrub_en,
    scrub_interval,
    err_corr,
    err_uncorr,
    err_addr
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  localparam DATA_LANE_W = 3;
  localparam WIN_HALF_W = 1;

  // banks of each core in split mode
  localparam [CW_TCM_BANKS-1:0] BANKS_ALL = {CW_TCM_BANKS{1'b1}};
  localparam [CW_TCM_BANKS-1:0] BANKS_LOW = {
    {(CW_TCM_BANKS / 2) {1'b0}}, {(CW_TCM_BANKS / 2) {1'b1}}
  };
  localparam [CW_TCM_BANKS-1:0] BANKS_HIGH = ~BANKS_LOW;

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;

  // split mode, static while the cores run
  input wire cfg_split;

  // reset warning and initialization
  input wire quiesce;
  output wire init_done;

  // port group 0, instruction fetch, word address
  input wire fetch_req_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] fetch_req_addr;
  output wire fetch_req_ready;
  output wire fetch_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] fetch_rsp_data;
  output wire fetch_rsp_err;

  // port group 1, core 1 fetch in split mode
  input wire fetch1_req_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] fetch1_req_addr;
  output wire fetch1_req_ready;
  output wire fetch1_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] fetch1_rsp_data;
  output wire fetch1_rsp_err;

  // port group 0, core data access, byte address
  input wire data_req_valid;
  input wire [CW_TCM_OFFSET_W-1:0] data_req_addr;
  input wire [CW_SIZE_W-1:0] data_req_size;
  input wire data_req_write;
  input wire [CW_AMO_OP_W-1:0] data_req_amo;
  input wire [CW_TCM_DATA_W-1:0] data_req_wdata;
  output wire data_req_ready;
  output wire data_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] data_rsp_rdata;
  output wire data_rsp_err;

  // port group 1, core 1 data access in split mode
  input wire data1_req_valid;
  input wire [CW_TCM_OFFSET_W-1:0] data1_req_addr;
  input wire [CW_SIZE_W-1:0] data1_req_size;
  input wire data1_req_write;
  input wire [CW_AMO_OP_W-1:0] data1_req_amo;
  input wire [CW_TCM_DATA_W-1:0] data1_req_wdata;
  output wire data1_req_ready;
  output wire data1_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] data1_rsp_rdata;
  output wire data1_rsp_err;

  // undo tap, port group 0 only
  output wire undo_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr;
  output wire [CW_TCM_DATA_W-1:0] undo_data;
  input wire undo_ready;

  // undo log restore writes
  input wire unwind_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  input wire [CW_TCM_DATA_W-1:0] unwind_data;
  output wire unwind_ready;

  // apb window, 32-bit word address
  input wire win_req_valid;
  input wire win_req_write;
  input wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  input wire [CW_TCM_WIN_DATA_W-1:0] win_req_wdata;
  input wire [CW_TCM_WIN_STRB_W-1:0] win_req_strb;
  input wire [CW_TCM_INJECT_W-1:0] win_req_inject;
  output wire win_req_ready;
  output wire win_rsp_valid;
  output wire [CW_TCM_WIN_DATA_W-1:0] win_rsp_rdata;
  output wire win_rsp_err;

  // scrubber
  input wire scrub_en;
  input wire [CW_TCM_SCRUB_CNT_W-1:0] scrub_interval;

  // error reports, one bit per source
  output wire [CW_TCM_SRCS-1:0] err_corr;
  output wire [CW_TCM_SRCS-1:0] err_uncorr;
  output reg [CW_TCM_WORD_ADDR_W-1:0] err_addr;

  reg tcm_run_q;
  wire tcm_split;
  wire [CW_TCM_BANKS-1:0] port0_banks;
  wire [CW_TCM_BANKS-1:0] port1_banks;
  wire [CW_TCM_BANKS-1:0] data0_route;
  wire [CW_TCM_BANKS-1:0] data1_route;
  wire [CW_TCM_BANKS-1:0] fetch0_route;
  wire [CW_TCM_BANKS-1:0] fetch1_route;
  wire data0_refuse;
  wire data1_refuse;
  wire fetch0_refuse;
  wire fetch1_refuse;
  wire tcm_init_write;
  wire [CW_TCM_ROW_W-1:0] tcm_init_row;
  wire tcm_arb_open;

  wire [CW_TCM_BANKS-1:0] sel_unwind;
  wire [CW_TCM_BANKS-1:0] sel_data;
  wire [CW_TCM_BANKS-1:0] sel_fetch;
  wire [CW_TCM_BANKS-1:0] sel_win;
  wire [CW_TCM_BANKS-1:0] sel_scrub;
  wire [CW_TCM_BANKS*CW_TCM_ACCS-1:0] bank_sel;
  wire [CW_TCM_BANKS*CW_TCM_CODE_W-1:0] bank_rdata;

  wire [CW_TCM_BANKS-1:0] merge_valid;
  wire [CW_TCM_BANKS*CW_TCM_ROW_W-1:0] merge_row;
  wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_data;
  wire [CW_TCM_BANKS*CW_TCM_DATA_W-1:0] merge_flip;
  wire [CW_TCM_BANKS-1:0] rmw_busy;

  wire data_rmw;
  wire data_rmw_s1;
  wire [CW_TCM_BANK_SEL_W-1:0] data_bank_s1;
  wire data_wr_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] data_wr_addr;
  wire [CW_TCM_DATA_W-1:0] data_wr_data;
  wire data_rep_corr;
  wire data_rep_uncorr;
  wire data_rep_merge;
  wire [CW_TCM_WORD_ADDR_W-1:0] data_rep_addr;

  wire data1_rmw_s1;
  wire [CW_TCM_BANK_SEL_W-1:0] data1_bank_s1;
  wire data1_wr_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] data1_wr_addr;
  wire [CW_TCM_DATA_W-1:0] data1_wr_data;
  wire data1_rep_corr;
  wire data1_rep_uncorr;
  wire data1_rep_merge;
  wire [CW_TCM_WORD_ADDR_W-1:0] data1_rep_addr;

  wire fetch_rep_corr;
  wire fetch_rep_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] fetch_rep_addr;
  wire fetch1_rep_corr;
  wire fetch1_rep_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] fetch1_rep_addr;

  wire win_write_s1;
  wire win_inject_s1;
  wire [CW_TCM_BANKS-1:0] inject_busy;
  wire [CW_TCM_BANK_SEL_W-1:0] win_bank_s1;
  wire win_wr_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] win_wr_addr;
  wire [CW_TCM_DATA_W-1:0] win_wr_data;
  wire [CW_TCM_DATA_W-1:0] win_wr_flip;
  wire win_rep_corr;
  wire win_rep_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] win_rep_addr;

  wire scrub_req_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] scrub_req_addr;
  wire scrub_req_ready;
  wire scrub_valid_s1;
  wire [CW_TCM_BANK_SEL_W-1:0] scrub_bank_s1;
  wire scrub_wr_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] scrub_wr_addr;
  wire [CW_TCM_DATA_W-1:0] scrub_wr_data;
  wire scrub_rep_corr;
  wire scrub_rep_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] scrub_rep_addr;

  // ports open one cycle after the functional reset ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcm_run_q <= 1'b0;
    end else begin
      tcm_run_q <= 1'b1;
    end
  end

  // initialization sweep
  cw_tcm_init u_init (
      .clk(clk),
      .rst_n(rst_n),
      .por_rst_n(por_rst_n),
      .init_run(tcm_run_q & ~quiesce),
      .init_write(tcm_init_write),
      .init_row(tcm_init_row),
      .init_done(init_done)
  );

  assign tcm_arb_open = tcm_run_q & init_done & ~quiesce;

  // port group 0 reaches every bank in lockstep and the low half in split mode, and port group
  // 1 only the high half in split mode, so a request outside them is refused without a bank access
  assign tcm_split = cfg_split & (CW_HAS_SPLIT != 0);
  assign port0_banks = tcm_split ? BANKS_LOW : BANKS_ALL;
  assign port1_banks = tcm_split ? BANKS_HIGH : {CW_TCM_BANKS{1'b0}};

  genvar bank;
  generate
    for (bank = 0; bank < CW_TCM_BANKS; bank = bank + 1) begin : gen_route
      assign data0_route[bank] = port0_banks[bank] &
          (data_req_addr[CW_TCM_OFFSET_W-1-:CW_TCM_BANK_SEL_W] == bank);
      assign data1_route[bank] = port1_banks[bank] &
          (data1_req_addr[CW_TCM_OFFSET_W-1-:CW_TCM_BANK_SEL_W] == bank);
      assign fetch0_route[bank] = port0_banks[bank] &
          (fetch_req_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W] == bank);
      assign fetch1_route[bank] = port1_banks[bank] &
          (fetch1_req_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W] == bank);
    end
  endgenerate

  assign data0_refuse = ~|data0_route;
  assign data1_refuse = ~|data1_route;
  assign fetch0_refuse = ~|fetch0_route;
  assign fetch1_refuse = ~|fetch1_route;

  // bank arbitration
  assign data_rmw = data_req_write | (data_req_amo != CW_AMO_NONE);

  cw_tcm_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_open(tcm_arb_open),
      .merge_valid(merge_valid),
      .rmw_busy(rmw_busy),
      .inject_busy(inject_busy),
      .unwind_valid(unwind_valid),
      .unwind_bank(unwind_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W]),
      .unwind_ready(unwind_ready),
      .undo_ready(undo_ready),
      .data0_valid(data_req_valid),
      .data0_rmw(data_rmw),
      .data0_route(data0_route),
      .data0_refuse(data0_refuse),
      .data0_ready(data_req_ready),
      .data1_valid(data1_req_valid),
      .data1_route(data1_route),
      .data1_refuse(data1_refuse),
      .data1_ready(data1_req_ready),
      .fetch0_valid(fetch_req_valid),
      .fetch0_route(fetch0_route),
      .fetch0_refuse(fetch0_refuse),
      .fetch0_ready(fetch_req_ready),
      .fetch1_valid(fetch1_req_valid),
      .fetch1_route(fetch1_route),
      .fetch1_refuse(fetch1_refuse),
      .fetch1_ready(fetch1_req_ready),
      .win_valid(win_req_valid),
      .win_bank(win_req_addr[CW_TCM_WIN_ADDR_W-1-:CW_TCM_BANK_SEL_W]),
      .win_ready(win_req_ready),
      .scrub_valid(scrub_req_valid),
      .scrub_bank(scrub_req_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W]),
      .scrub_ready(scrub_req_ready),
      .sel_unwind(sel_unwind),
      .sel_data(sel_data),
      .sel_fetch(sel_fetch),
      .sel_win(sel_win),
      .sel_scrub(sel_scrub)
  );

  // merge writes and read-modify-writes in flight, per bank
  generate
    for (bank = 0; bank < CW_TCM_BANKS; bank = bank + 1) begin : gen_bank
      wire data_hit;
      wire data1_hit;
      wire win_hit;
      wire scrub_hit;
      wire [CW_TCM_ROW_W-1:0] data_row;
      wire [CW_TCM_ROW_W-1:0] fetch_row;

      assign data_hit = data_wr_valid & (data_wr_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W] == bank);
      assign data1_hit = data1_wr_valid &
          (data1_wr_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W] == bank);
      assign win_hit = win_wr_valid & (win_wr_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W] == bank);
      assign scrub_hit = scrub_wr_valid &
          (scrub_wr_addr[CW_TCM_WORD_ADDR_W-1:CW_TCM_ROW_W] == bank);

      assign merge_valid[bank] = data_hit | data1_hit | win_hit | scrub_hit;
      assign merge_row[bank*CW_TCM_ROW_W+:CW_TCM_ROW_W] =
          ({CW_TCM_ROW_W{data_hit}} & data_wr_addr[CW_TCM_ROW_W-1:0])
          | ({CW_TCM_ROW_W{data1_hit}} & data1_wr_addr[CW_TCM_ROW_W-1:0])
          | ({CW_TCM_ROW_W{win_hit}} & win_wr_addr[CW_TCM_ROW_W-1:0])
          | ({CW_TCM_ROW_W{scrub_hit}} & scrub_wr_addr[CW_TCM_ROW_W-1:0]);
      assign merge_data[bank*CW_TCM_DATA_W+:CW_TCM_DATA_W] =
          ({CW_TCM_DATA_W{data_hit}} & data_wr_data)
          | ({CW_TCM_DATA_W{data1_hit}} & data1_wr_data)
          | ({CW_TCM_DATA_W{win_hit}} & win_wr_data)
          | ({CW_TCM_DATA_W{scrub_hit}} & scrub_wr_data);
      assign merge_flip[bank*CW_TCM_DATA_W+:CW_TCM_DATA_W] = {CW_TCM_DATA_W{win_hit}} & win_wr_flip;

      assign rmw_busy[bank] = (data_rmw_s1 & (data_bank_s1 == bank)) |
          (data1_rmw_s1 & (data1_bank_s1 == bank)) | (win_write_s1 & (win_bank_s1 == bank)) |
          (scrub_valid_s1 & (scrub_bank_s1 == bank));
      assign inject_busy[bank] = win_inject_s1 & (win_bank_s1 == bank);

      // core rows, from the port that owns the bank in the current mode
      assign data_row = port1_banks[bank] ? data1_req_addr[DATA_LANE_W+:CW_TCM_ROW_W] :
          data_req_addr[DATA_LANE_W+:CW_TCM_ROW_W];
      assign fetch_row = port1_banks[bank] ? fetch1_req_addr[CW_TCM_ROW_W-1:0] :
          fetch_req_addr[CW_TCM_ROW_W-1:0];

      // bank port
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_INIT] = tcm_init_write;
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_UNWIND] = sel_unwind[bank];
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_MERGE] = merge_valid[bank];
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_DATA] = sel_data[bank];
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_FETCH] = sel_fetch[bank];
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_WINDOW] = sel_win[bank];
      assign bank_sel[bank*CW_TCM_ACCS+CW_TCM_ACC_SCRUB] = sel_scrub[bank];

      cw_tcm_bank #(
          .TCM_ID (TCM_ID),
          .BANK_ID(bank)
      ) u_bank (
          .clk(clk),
          .bank_sel(bank_sel[bank*CW_TCM_ACCS+:CW_TCM_ACCS]),
          .bank_rows({
            scrub_req_addr[CW_TCM_ROW_W-1:0],
            win_req_addr[WIN_HALF_W+:CW_TCM_ROW_W],
            fetch_row,
            data_row,
            merge_row[bank*CW_TCM_ROW_W+:CW_TCM_ROW_W],
            unwind_addr[CW_TCM_ROW_W-1:0],
            tcm_init_row
          }),
          .bank_unwind_data(unwind_data),
          .bank_merge_data(merge_data[bank*CW_TCM_DATA_W+:CW_TCM_DATA_W]),
          .bank_merge_flip(merge_flip[bank*CW_TCM_DATA_W+:CW_TCM_DATA_W]),
          .bank_rdata(bank_rdata[bank*CW_TCM_CODE_W+:CW_TCM_CODE_W])
      );
    end
  endgenerate

  // ports
  cw_tcm_data #(
      .TCM_ID(TCM_ID)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .data_accept(data_req_valid & data_req_ready),
      .data_req_refuse(data0_refuse),
      .data_req_addr(data_req_addr),
      .data_req_size(data_req_size),
      .data_req_write(data_req_write),
      .data_req_amo(data_req_amo),
      .data_req_wdata(data_req_wdata),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .data_rsp_valid(data_rsp_valid),
      .data_rsp_rdata(data_rsp_rdata),
      .data_rsp_err(data_rsp_err),
      .undo_valid(undo_valid),
      .undo_addr(undo_addr),
      .undo_data(undo_data),
      .data_rmw_s1(data_rmw_s1),
      .data_bank_s1(data_bank_s1),
      .data_wr_valid(data_wr_valid),
      .data_wr_addr(data_wr_addr),
      .data_wr_data(data_wr_data),
      .data_rep_corr(data_rep_corr),
      .data_rep_uncorr(data_rep_uncorr),
      .data_rep_merge(data_rep_merge),
      .data_rep_addr(data_rep_addr)
  );

  cw_tcm_fetch #(
      .TCM_ID(TCM_ID)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_accept(fetch_req_valid & fetch_req_ready),
      .fetch_req_refuse(fetch0_refuse),
      .fetch_req_addr(fetch_req_addr),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_data(fetch_rsp_data),
      .fetch_rsp_err(fetch_rsp_err),
      .fetch_rep_corr(fetch_rep_corr),
      .fetch_rep_uncorr(fetch_rep_uncorr),
      .fetch_rep_addr(fetch_rep_addr)
  );

  // port group 1 pipelines, without an undo tap
  generate
    if (CW_HAS_SPLIT != 0) begin : gen_port1
      /* verilator lint_off UNUSEDSIGNAL */
      // there is no undo log in split mode
      wire data1_undo_valid;
      wire [CW_TCM_WORD_ADDR_W-1:0] data1_undo_addr;
      wire [CW_TCM_DATA_W-1:0] data1_undo_data;
      /* verilator lint_on UNUSEDSIGNAL */

      cw_tcm_data #(
          .TCM_ID(TCM_ID)
      ) u_data1 (
          .clk(clk),
          .rst_n(rst_n),
          .data_accept(data1_req_valid & data1_req_ready),
          .data_req_refuse(data1_refuse),
          .data_req_addr(data1_req_addr),
          .data_req_size(data1_req_size),
          .data_req_write(data1_req_write),
          .data_req_amo(data1_req_amo),
          .data_req_wdata(data1_req_wdata),
          .bank_rdata(bank_rdata),
          .merge_valid(merge_valid),
          .merge_row(merge_row),
          .merge_data(merge_data),
          .data_rsp_valid(data1_rsp_valid),
          .data_rsp_rdata(data1_rsp_rdata),
          .data_rsp_err(data1_rsp_err),
          .undo_valid(data1_undo_valid),
          .undo_addr(data1_undo_addr),
          .undo_data(data1_undo_data),
          .data_rmw_s1(data1_rmw_s1),
          .data_bank_s1(data1_bank_s1),
          .data_wr_valid(data1_wr_valid),
          .data_wr_addr(data1_wr_addr),
          .data_wr_data(data1_wr_data),
          .data_rep_corr(data1_rep_corr),
          .data_rep_uncorr(data1_rep_uncorr),
          .data_rep_merge(data1_rep_merge),
          .data_rep_addr(data1_rep_addr)
      );

      cw_tcm_fetch #(
          .TCM_ID(TCM_ID)
      ) u_fetch1 (
          .clk(clk),
          .rst_n(rst_n),
          .fetch_accept(fetch1_req_valid & fetch1_req_ready),
          .fetch_req_refuse(fetch1_refuse),
          .fetch_req_addr(fetch1_req_addr),
          .bank_rdata(bank_rdata),
          .merge_valid(merge_valid),
          .merge_row(merge_row),
          .merge_data(merge_data),
          .fetch_rsp_valid(fetch1_rsp_valid),
          .fetch_rsp_data(fetch1_rsp_data),
          .fetch_rsp_err(fetch1_rsp_err),
          .fetch_rep_corr(fetch1_rep_corr),
          .fetch_rep_uncorr(fetch1_rep_uncorr),
          .fetch_rep_addr(fetch1_rep_addr)
      );
    end else begin : gen_no_port1
      /* verilator lint_off UNUSEDSIGNAL */
      // port group 1 is never served without split mode
      wire data1_unused = &{1'b0, data1_req_valid, data1_req_addr, data1_req_size, data1_req_write,
          data1_req_amo, data1_req_wdata, data1_req_ready, fetch1_req_valid, fetch1_req_addr,
          fetch1_req_ready, fetch1_route, data1_route};
      /* verilator lint_on UNUSEDSIGNAL */

      assign data1_rsp_valid = 1'b0;
      assign data1_rsp_rdata = {CW_TCM_DATA_W{1'b0}};
      assign data1_rsp_err = 1'b0;
      assign data1_rmw_s1 = 1'b0;
      assign data1_bank_s1 = {CW_TCM_BANK_SEL_W{1'b0}};
      assign data1_wr_valid = 1'b0;
      assign data1_wr_addr = {CW_TCM_WORD_ADDR_W{1'b0}};
      assign data1_wr_data = {CW_TCM_DATA_W{1'b0}};
      assign data1_rep_corr = 1'b0;
      assign data1_rep_uncorr = 1'b0;
      assign data1_rep_merge = 1'b0;
      assign data1_rep_addr = {CW_TCM_WORD_ADDR_W{1'b0}};
      assign fetch1_rsp_valid = 1'b0;
      assign fetch1_rsp_data = {CW_TCM_DATA_W{1'b0}};
      assign fetch1_rsp_err = 1'b0;
      assign fetch1_rep_corr = 1'b0;
      assign fetch1_rep_uncorr = 1'b0;
      assign fetch1_rep_addr = {CW_TCM_WORD_ADDR_W{1'b0}};
    end
  endgenerate

  cw_tcm_win #(
      .TCM_ID(TCM_ID)
  ) u_win (
      .clk(clk),
      .rst_n(rst_n),
      .win_accept(win_req_valid & win_req_ready),
      .win_req_write(win_req_write),
      .win_req_addr(win_req_addr),
      .win_req_wdata(win_req_wdata),
      .win_req_strb(win_req_strb),
      .win_req_inject(win_req_inject),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .win_rsp_valid(win_rsp_valid),
      .win_rsp_rdata(win_rsp_rdata),
      .win_rsp_err(win_rsp_err),
      .win_write_s1(win_write_s1),
      .win_inject_s1(win_inject_s1),
      .win_bank_s1(win_bank_s1),
      .win_wr_valid(win_wr_valid),
      .win_wr_addr(win_wr_addr),
      .win_wr_data(win_wr_data),
      .win_wr_flip(win_wr_flip),
      .win_rep_corr(win_rep_corr),
      .win_rep_uncorr(win_rep_uncorr),
      .win_rep_addr(win_rep_addr)
  );

  cw_tcm_scrub #(
      .TCM_ID(TCM_ID)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_en(scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_req_valid(scrub_req_valid),
      .scrub_req_addr(scrub_req_addr),
      .scrub_accept(scrub_req_valid & scrub_req_ready),
      .bank_rdata(bank_rdata),
      .merge_valid(merge_valid),
      .merge_row(merge_row),
      .merge_data(merge_data),
      .scrub_valid_s1(scrub_valid_s1),
      .scrub_bank_s1(scrub_bank_s1),
      .scrub_wr_valid(scrub_wr_valid),
      .scrub_wr_addr(scrub_wr_addr),
      .scrub_wr_data(scrub_wr_data),
      .scrub_rep_corr(scrub_rep_corr),
      .scrub_rep_uncorr(scrub_rep_uncorr),
      .scrub_rep_addr(scrub_rep_addr)
  );

  // error reports, both port groups on one source bit
  assign err_corr[CW_TCM_SRC_FETCH] = fetch_rep_corr | fetch1_rep_corr;
  assign err_corr[CW_TCM_SRC_DATA] = (data_rep_corr & ~data_rep_merge) |
      (data1_rep_corr & ~data1_rep_merge);
  assign err_corr[CW_TCM_SRC_MERGE] = (data_rep_corr & data_rep_merge) |
      (data1_rep_corr & data1_rep_merge);
  assign err_corr[CW_TCM_SRC_WINDOW] = win_rep_corr;
  assign err_corr[CW_TCM_SRC_SCRUB] = scrub_rep_corr;

  assign err_uncorr[CW_TCM_SRC_FETCH] = fetch_rep_uncorr | fetch1_rep_uncorr;
  assign err_uncorr[CW_TCM_SRC_DATA] = (data_rep_uncorr & ~data_rep_merge) |
      (data1_rep_uncorr & ~data1_rep_merge);
  assign err_uncorr[CW_TCM_SRC_MERGE] = (data_rep_uncorr & data_rep_merge) |
      (data1_rep_uncorr & data1_rep_merge);
  assign err_uncorr[CW_TCM_SRC_WINDOW] = win_rep_uncorr;
  assign err_uncorr[CW_TCM_SRC_SCRUB] = scrub_rep_uncorr;

  // address of the most severe report, sources in port order, port group 0 first
  always @(*) begin
    if (fetch_rep_uncorr) begin
      err_addr = fetch_rep_addr;
    end else if (fetch1_rep_uncorr) begin
      err_addr = fetch1_rep_addr;
    end else if (data_rep_uncorr) begin
      err_addr = data_rep_addr;
    end else if (data1_rep_uncorr) begin
      err_addr = data1_rep_addr;
    end else if (win_rep_uncorr) begin
      err_addr = win_rep_addr;
    end else if (scrub_rep_uncorr) begin
      err_addr = scrub_rep_addr;
    end else if (fetch_rep_corr) begin
      err_addr = fetch_rep_addr;
    end else if (fetch1_rep_corr) begin
      err_addr = fetch1_rep_addr;
    end else if (data_rep_corr) begin
      err_addr = data_rep_addr;
    end else if (data1_rep_corr) begin
      err_addr = data1_rep_addr;
    end else if (win_rep_corr) begin
      err_addr = win_rep_addr;
    end else begin
      err_addr = scrub_rep_addr;
    end
  end

endmodule
