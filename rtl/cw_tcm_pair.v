module cw_tcm_pair (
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
    core1_fetch_req_valid,
    core1_fetch_req_addr,
    core1_fetch_req_ready,
    core1_fetch_rsp_valid,
    core1_fetch_rsp_data,
    core1_fetch_rsp_err,
    core1_data_req_valid,
    core1_data_req_addr,
    core1_data_req_size,
    core1_data_req_write,
    core1_data_req_amo,
    core1_data_req_wdata,
    core1_data_req_ready,
    core1_data_rsp_valid,
    core1_data_rsp_rdata,
    core1_data_rsp_err,
    undo_valid,
    undo_addr,
    undo_data,
    undo_ready,
    unwind_valid,
    unwind_addr,
    unwind_data,
    unwind_ready,
    win_req_valid,
    win_req_ready,
    win_req_write,
    win_req_tcm,
    win_req_addr,
    win_req_wdata,
    win_req_strb,
    win_req_inject,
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

  localparam WORD_LSB = 3;

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;
  input wire cfg_split;
  input wire quiesce;
  output wire init_done;

  // main core fetch, itcm only
  input wire fetch_req_valid;
  input wire [CW_ADDR_W-1:0] fetch_req_addr;
  output wire fetch_req_ready;
  output wire fetch_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] fetch_rsp_data;
  output wire fetch_rsp_err;

  // main core data, either tcm
  input wire data_req_valid;
  input wire [CW_ADDR_W-1:0] data_req_addr;
  input wire [CW_SIZE_W-1:0] data_req_size;
  input wire data_req_write;
  input wire [CW_AMO_OP_W-1:0] data_req_amo;
  input wire [CW_XLEN-1:0] data_req_wdata;
  output wire data_req_ready;
  output wire data_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] data_rsp_rdata;
  output wire data_rsp_err;

  // core 1 in split mode, fetch and data on port group 1 of the tcms
  input wire core1_fetch_req_valid;
  input wire [CW_ADDR_W-1:0] core1_fetch_req_addr;
  output wire core1_fetch_req_ready;
  output wire core1_fetch_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] core1_fetch_rsp_data;
  output wire core1_fetch_rsp_err;
  input wire core1_data_req_valid;
  input wire [CW_ADDR_W-1:0] core1_data_req_addr;
  input wire [CW_SIZE_W-1:0] core1_data_req_size;
  input wire core1_data_req_write;
  input wire [CW_AMO_OP_W-1:0] core1_data_req_amo;
  input wire [CW_XLEN-1:0] core1_data_req_wdata;
  output wire core1_data_req_ready;
  output wire core1_data_rsp_valid;
  output wire [CW_TCM_DATA_W-1:0] core1_data_rsp_rdata;
  output wire core1_data_rsp_err;

  // dtcm old-data tap and unwind writes
  output wire undo_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] undo_addr;
  output wire [CW_TCM_DATA_W-1:0] undo_data;
  input wire undo_ready;
  input wire unwind_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] unwind_addr;
  input wire [CW_TCM_DATA_W-1:0] unwind_data;
  output wire unwind_ready;

  // apb window
  input wire win_req_valid;
  output wire win_req_ready;
  input wire win_req_write;
  input wire win_req_tcm;
  input wire [CW_TCM_WIN_ADDR_W-1:0] win_req_addr;
  input wire [CW_APB_DATA_W-1:0] win_req_wdata;
  input wire [CW_TCM_WIN_STRB_W-1:0] win_req_strb;
  input wire [CW_TCM_INJECT_W-1:0] win_req_inject;
  output wire win_rsp_valid;
  output wire [CW_APB_DATA_W-1:0] win_rsp_rdata;
  output wire win_rsp_err;

  // scrubbers
  input wire scrub_en;
  input wire [CW_TCM_SCRUB_CNT_W-1:0] scrub_interval;

  // ecc reports, with the core-view byte address of the reported word
  output wire err_corr;
  output wire err_uncorr;
  output wire [CW_ADDR_W-1:0] err_addr;

  wire dmem_to_dtcm;
  wire core1_to_dtcm;
  wire itcm_fetch1_req_ready;
  wire itcm_fetch1_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] itcm_fetch1_rsp_data;
  wire itcm_fetch1_rsp_err;
  wire itcm_data1_req_valid;
  wire itcm_data1_req_ready;
  wire itcm_data1_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] itcm_data1_rsp_rdata;
  wire itcm_data1_rsp_err;
  wire dtcm_fetch1_req_ready;
  wire dtcm_fetch1_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] dtcm_fetch1_rsp_data;
  wire dtcm_fetch1_rsp_err;
  wire dtcm_data1_req_valid;
  wire dtcm_data1_req_ready;
  wire dtcm_data1_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] dtcm_data1_rsp_rdata;
  wire dtcm_data1_rsp_err;
  wire itcm_init_done;
  wire itcm_fetch_req_ready;
  wire itcm_fetch_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] itcm_fetch_rsp_data;
  wire itcm_fetch_rsp_err;
  wire itcm_data_req_valid;
  wire itcm_data_req_ready;
  wire itcm_data_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] itcm_data_rsp_rdata;
  wire itcm_data_rsp_err;
  wire itcm_undo_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] itcm_undo_addr;
  wire [CW_TCM_DATA_W-1:0] itcm_undo_data;
  wire itcm_unwind_ready;
  wire itcm_win_req_valid;
  wire itcm_win_req_ready;
  wire itcm_win_rsp_valid;
  wire [CW_TCM_WIN_DATA_W-1:0] itcm_win_rsp_rdata;
  wire itcm_win_rsp_err;
  wire [CW_TCM_SRCS-1:0] itcm_err_corr;
  wire [CW_TCM_SRCS-1:0] itcm_err_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] itcm_err_addr;
  wire dtcm_init_done;
  wire dtcm_fetch_req_ready;
  wire dtcm_fetch_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] dtcm_fetch_rsp_data;
  wire dtcm_fetch_rsp_err;
  wire dtcm_data_req_valid;
  wire dtcm_data_req_ready;
  wire dtcm_data_rsp_valid;
  wire [CW_TCM_DATA_W-1:0] dtcm_data_rsp_rdata;
  wire dtcm_data_rsp_err;
  wire dtcm_undo_valid;
  wire [CW_TCM_WORD_ADDR_W-1:0] dtcm_undo_addr;
  wire [CW_TCM_DATA_W-1:0] dtcm_undo_data;
  wire dtcm_unwind_ready;
  wire dtcm_win_req_valid;
  wire dtcm_win_req_ready;
  wire dtcm_win_rsp_valid;
  wire [CW_TCM_WIN_DATA_W-1:0] dtcm_win_rsp_rdata;
  wire dtcm_win_rsp_err;
  wire [CW_TCM_SRCS-1:0] dtcm_err_corr;
  wire [CW_TCM_SRCS-1:0] dtcm_err_uncorr;
  wire [CW_TCM_WORD_ADDR_W-1:0] dtcm_err_addr;

  // data accesses go to the tcm named by address bit 16
  assign dmem_to_dtcm = (data_req_addr[CW_ADDR_W-1:CW_TCM_OFFSET_W] ==
      CW_DTCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W]);
  assign itcm_data_req_valid = data_req_valid & ~dmem_to_dtcm;
  assign dtcm_data_req_valid = data_req_valid & dmem_to_dtcm;
  assign data_req_ready = dmem_to_dtcm ? dtcm_data_req_ready : itcm_data_req_ready;

  // both tcms answer exactly two cycles after acceptance, so responses never meet
  assign data_rsp_valid = itcm_data_rsp_valid | dtcm_data_rsp_valid;
  assign data_rsp_rdata = dtcm_data_rsp_valid ? dtcm_data_rsp_rdata : itcm_data_rsp_rdata;
  assign data_rsp_err = dtcm_data_rsp_valid ? dtcm_data_rsp_err : itcm_data_rsp_err;

  assign core1_to_dtcm = (core1_data_req_addr[CW_ADDR_W-1:CW_TCM_OFFSET_W] ==
      CW_DTCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W]);
  assign itcm_data1_req_valid = core1_data_req_valid & ~core1_to_dtcm;
  assign dtcm_data1_req_valid = core1_data_req_valid & core1_to_dtcm;
  assign core1_data_req_ready = core1_to_dtcm ? dtcm_data1_req_ready : itcm_data1_req_ready;
  assign core1_data_rsp_valid = itcm_data1_rsp_valid | dtcm_data1_rsp_valid;
  assign core1_data_rsp_rdata = dtcm_data1_rsp_valid ? dtcm_data1_rsp_rdata : itcm_data1_rsp_rdata;
  assign core1_data_rsp_err = dtcm_data1_rsp_valid ? dtcm_data1_rsp_err : itcm_data1_rsp_err;

  assign core1_fetch_req_ready = itcm_fetch1_req_ready;
  assign core1_fetch_rsp_valid = itcm_fetch1_rsp_valid;
  assign core1_fetch_rsp_data = itcm_fetch1_rsp_data;
  assign core1_fetch_rsp_err = itcm_fetch1_rsp_err;

  assign fetch_req_ready = itcm_fetch_req_ready;
  assign fetch_rsp_valid = itcm_fetch_rsp_valid;
  assign fetch_rsp_data = itcm_fetch_rsp_data;
  assign fetch_rsp_err = itcm_fetch_rsp_err;

  // window to the tcm named by the apb address
  assign itcm_win_req_valid = win_req_valid & ~win_req_tcm;
  assign dtcm_win_req_valid = win_req_valid & win_req_tcm;
  assign win_req_ready = win_req_tcm ? dtcm_win_req_ready : itcm_win_req_ready;
  assign win_rsp_valid = itcm_win_rsp_valid | dtcm_win_rsp_valid;
  assign win_rsp_rdata = dtcm_win_rsp_valid ? dtcm_win_rsp_rdata : itcm_win_rsp_rdata;
  assign win_rsp_err = dtcm_win_rsp_valid ? dtcm_win_rsp_err : itcm_win_rsp_err;

  assign init_done = itcm_init_done & dtcm_init_done;

  cw_tcm #(
      .TCM_ID(0)
  ) u_itcm (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_rst_n       (por_rst_n),
      .cfg_split       (cfg_split),
      .quiesce         (quiesce),
      .init_done       (itcm_init_done),
      .fetch_req_valid (fetch_req_valid),
      .fetch_req_addr  (fetch_req_addr[CW_TCM_OFFSET_W-1:WORD_LSB]),
      .fetch_req_ready (itcm_fetch_req_ready),
      .fetch_rsp_valid (itcm_fetch_rsp_valid),
      .fetch_rsp_data  (itcm_fetch_rsp_data),
      .fetch_rsp_err   (itcm_fetch_rsp_err),
      .fetch1_req_valid(core1_fetch_req_valid),
      .fetch1_req_addr (core1_fetch_req_addr[CW_TCM_OFFSET_W-1:WORD_LSB]),
      .fetch1_req_ready(itcm_fetch1_req_ready),
      .fetch1_rsp_valid(itcm_fetch1_rsp_valid),
      .fetch1_rsp_data (itcm_fetch1_rsp_data),
      .fetch1_rsp_err  (itcm_fetch1_rsp_err),
      .data_req_valid  (itcm_data_req_valid),
      .data_req_addr   (data_req_addr[CW_TCM_OFFSET_W-1:0]),
      .data_req_size   (data_req_size),
      .data_req_write  (data_req_write),
      .data_req_amo    (data_req_amo),
      .data_req_wdata  (data_req_wdata),
      .data_req_ready  (itcm_data_req_ready),
      .data_rsp_valid  (itcm_data_rsp_valid),
      .data_rsp_rdata  (itcm_data_rsp_rdata),
      .data_rsp_err    (itcm_data_rsp_err),
      .data1_req_valid (itcm_data1_req_valid),
      .data1_req_addr  (core1_data_req_addr[CW_TCM_OFFSET_W-1:0]),
      .data1_req_size  (core1_data_req_size),
      .data1_req_write (core1_data_req_write),
      .data1_req_amo   (core1_data_req_amo),
      .data1_req_wdata (core1_data_req_wdata),
      .data1_req_ready (itcm_data1_req_ready),
      .data1_rsp_valid (itcm_data1_rsp_valid),
      .data1_rsp_rdata (itcm_data1_rsp_rdata),
      .data1_rsp_err   (itcm_data1_rsp_err),
      .undo_valid      (itcm_undo_valid),
      .undo_addr       (itcm_undo_addr),
      .undo_data       (itcm_undo_data),
      .undo_ready      (1'b1),
      .unwind_valid    (1'b0),
      .unwind_addr     ({CW_TCM_WORD_ADDR_W{1'b0}}),
      .unwind_data     ({CW_TCM_DATA_W{1'b0}}),
      .unwind_ready    (itcm_unwind_ready),
      .win_req_valid   (itcm_win_req_valid),
      .win_req_write   (win_req_write),
      .win_req_addr    (win_req_addr),
      .win_req_wdata   (win_req_wdata),
      .win_req_strb    (win_req_strb),
      .win_req_inject  (win_req_inject),
      .win_req_ready   (itcm_win_req_ready),
      .win_rsp_valid   (itcm_win_rsp_valid),
      .win_rsp_rdata   (itcm_win_rsp_rdata),
      .win_rsp_err     (itcm_win_rsp_err),
      .scrub_en        (scrub_en),
      .scrub_interval  (scrub_interval),
      .err_corr        (itcm_err_corr),
      .err_uncorr      (itcm_err_uncorr),
      .err_addr        (itcm_err_addr)
  );

  // the dtcm is never fetched from
  cw_tcm #(
      .TCM_ID(1)
  ) u_dtcm (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_rst_n       (por_rst_n),
      .cfg_split       (cfg_split),
      .quiesce         (quiesce),
      .init_done       (dtcm_init_done),
      .fetch_req_valid (1'b0),
      .fetch_req_addr  ({CW_TCM_WORD_ADDR_W{1'b0}}),
      .fetch_req_ready (dtcm_fetch_req_ready),
      .fetch_rsp_valid (dtcm_fetch_rsp_valid),
      .fetch_rsp_data  (dtcm_fetch_rsp_data),
      .fetch_rsp_err   (dtcm_fetch_rsp_err),
      .fetch1_req_valid(1'b0),
      .fetch1_req_addr ({CW_TCM_WORD_ADDR_W{1'b0}}),
      .fetch1_req_ready(dtcm_fetch1_req_ready),
      .fetch1_rsp_valid(dtcm_fetch1_rsp_valid),
      .fetch1_rsp_data (dtcm_fetch1_rsp_data),
      .fetch1_rsp_err  (dtcm_fetch1_rsp_err),
      .data_req_valid  (dtcm_data_req_valid),
      .data_req_addr   (data_req_addr[CW_TCM_OFFSET_W-1:0]),
      .data_req_size   (data_req_size),
      .data_req_write  (data_req_write),
      .data_req_amo    (data_req_amo),
      .data_req_wdata  (data_req_wdata),
      .data_req_ready  (dtcm_data_req_ready),
      .data_rsp_valid  (dtcm_data_rsp_valid),
      .data_rsp_rdata  (dtcm_data_rsp_rdata),
      .data_rsp_err    (dtcm_data_rsp_err),
      .data1_req_valid (dtcm_data1_req_valid),
      .data1_req_addr  (core1_data_req_addr[CW_TCM_OFFSET_W-1:0]),
      .data1_req_size  (core1_data_req_size),
      .data1_req_write (core1_data_req_write),
      .data1_req_amo   (core1_data_req_amo),
      .data1_req_wdata (core1_data_req_wdata),
      .data1_req_ready (dtcm_data1_req_ready),
      .data1_rsp_valid (dtcm_data1_rsp_valid),
      .data1_rsp_rdata (dtcm_data1_rsp_rdata),
      .data1_rsp_err   (dtcm_data1_rsp_err),
      .undo_valid      (dtcm_undo_valid),
      .undo_addr       (dtcm_undo_addr),
      .undo_data       (dtcm_undo_data),
      .undo_ready      (undo_ready),
      .unwind_valid    (unwind_valid),
      .unwind_addr     (unwind_addr),
      .unwind_data     (unwind_data),
      .unwind_ready    (dtcm_unwind_ready),
      .win_req_valid   (dtcm_win_req_valid),
      .win_req_write   (win_req_write),
      .win_req_addr    (win_req_addr),
      .win_req_wdata   (win_req_wdata),
      .win_req_strb    (win_req_strb),
      .win_req_inject  (win_req_inject),
      .win_req_ready   (dtcm_win_req_ready),
      .win_rsp_valid   (dtcm_win_rsp_valid),
      .win_rsp_rdata   (dtcm_win_rsp_rdata),
      .win_rsp_err     (dtcm_win_rsp_err),
      .scrub_en        (scrub_en),
      .scrub_interval  (scrub_interval),
      .err_corr        (dtcm_err_corr),
      .err_uncorr      (dtcm_err_uncorr),
      .err_addr        (dtcm_err_addr)
  );

  // dtcm recovery ports, as the itcm takes no stores and has nothing to undo
  assign undo_valid = dtcm_undo_valid;
  assign undo_addr = dtcm_undo_addr;
  assign undo_data = dtcm_undo_data;
  assign unwind_ready = dtcm_unwind_ready;

  // reports of both tcms, and the address of the one that takes precedence
  assign err_corr = |{itcm_err_corr, dtcm_err_corr};
  assign err_uncorr = |{itcm_err_uncorr, dtcm_err_uncorr};
  assign err_addr = (|{itcm_err_corr, itcm_err_uncorr}) ?
      {CW_ITCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W], itcm_err_addr, {WORD_LSB{1'b0}}} :
      {CW_DTCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W], dtcm_err_addr, {WORD_LSB{1'b0}}};

  // the dtcm has no fetch port user, the itcm no undo, and fetches stay inside the itcm
  wire unused_outputs = &{
    1'b0,
    fetch_req_addr[CW_ADDR_W-1:CW_TCM_OFFSET_W],
    fetch_req_addr[WORD_LSB-1:0],
    core1_fetch_req_addr[CW_ADDR_W-1:CW_TCM_OFFSET_W],
    core1_fetch_req_addr[WORD_LSB-1:0],
    dtcm_fetch1_req_ready,
    dtcm_fetch1_rsp_valid,
    dtcm_fetch1_rsp_data,
    dtcm_fetch1_rsp_err,
    itcm_undo_valid,
    itcm_undo_addr,
    itcm_undo_data,
    itcm_unwind_ready,
    dtcm_fetch_req_ready,
    dtcm_fetch_rsp_valid,
    dtcm_fetch_rsp_data,
    dtcm_fetch_rsp_err
  };

endmodule
