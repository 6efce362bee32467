module cw_tcm_arb (
    clk,
    rst_n,
    arb_open,
    merge_valid,
    rmw_busy,
    inject_busy,
    unwind_valid,
    unwind_bank,
    unwind_ready,
    undo_ready,
    data0_valid,
    data0_rmw,
    data0_route,
    data0_refuse,
    data0_ready,
    data1_valid,
    data1_route,
    data1_refuse,
    data1_ready,
    fetch0_valid,
    fetch0_route,
    fetch0_refuse,
    fetch0_ready,
    fetch1_valid,
    fetch1_route,
    fetch1_refuse,
    fetch1_ready,
    win_valid,
    win_bank,
    win_ready,
    scrub_valid,
    scrub_bank,
    scrub_ready,
    sel_unwind,
    sel_data,
    sel_fetch,
    sel_win,
    sel_scrub
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"

  localparam [CW_TCM_WAIT_W-1:0] WAIT_BEFORE_AGED = CW_TCM_WAIT_LIMIT - 1'b1;

  input wire clk;
  input wire rst_n;

  // banks open to new accesses
  input wire arb_open;
  input wire [CW_TCM_BANKS-1:0] merge_valid;
  input wire [CW_TCM_BANKS-1:0] rmw_busy;
  input wire [CW_TCM_BANKS-1:0] inject_busy;

  // requesters, highest priority first
  input wire unwind_valid;
  input wire [CW_TCM_BANK_SEL_W-1:0] unwind_bank;
  output wire unwind_ready;
  input wire undo_ready;

  // core ports, bank one-hot within the port's own half, refused outside it
  input wire data0_valid;
  input wire data0_rmw;
  input wire [CW_TCM_BANKS-1:0] data0_route;
  input wire data0_refuse;
  output wire data0_ready;
  input wire data1_valid;
  input wire [CW_TCM_BANKS-1:0] data1_route;
  input wire data1_refuse;
  output wire data1_ready;
  input wire fetch0_valid;
  input wire [CW_TCM_BANKS-1:0] fetch0_route;
  input wire fetch0_refuse;
  output wire fetch0_ready;
  input wire fetch1_valid;
  input wire [CW_TCM_BANKS-1:0] fetch1_route;
  input wire fetch1_refuse;
  output wire fetch1_ready;

  input wire win_valid;
  input wire [CW_TCM_BANK_SEL_W-1:0] win_bank;
  output wire win_ready;
  input wire scrub_valid;
  input wire [CW_TCM_BANK_SEL_W-1:0] scrub_bank;
  output wire scrub_ready;

  // grants per bank
  output wire [CW_TCM_BANKS-1:0] sel_unwind;
  output wire [CW_TCM_BANKS-1:0] sel_data;
  output wire [CW_TCM_BANKS-1:0] sel_fetch;
  output wire [CW_TCM_BANKS-1:0] sel_win;
  output wire [CW_TCM_BANKS-1:0] sel_scrub;

  reg [CW_TCM_WAIT_W-1:0] arb_win_wait_q;
  reg [CW_TCM_WAIT_W-1:0] arb_scrub_wait_q;
  reg [CW_TCM_BANKS-1:0] arb_win_claim_q;
  wire arb_win_promoted;
  wire arb_win_aging;
  wire arb_scrub_promoted;
  wire arb_data0_room;

  wire [CW_TCM_BANKS-1:0] arb_unwind_hit;
  wire [CW_TCM_BANKS-1:0] arb_data_req;
  wire [CW_TCM_BANKS-1:0] arb_fetch_req;
  wire [CW_TCM_BANKS-1:0] arb_win_hit;
  wire [CW_TCM_BANKS-1:0] arb_scrub_hit;
  wire [CW_TCM_BANKS-1:0] arb_bank_open;
  wire [CW_TCM_BANKS-1:0] arb_unwind_free;
  wire [CW_TCM_BANKS-1:0] arb_take_unwind;
  wire [CW_TCM_BANKS-1:0] arb_promoted_free;
  wire [CW_TCM_BANKS-1:0] arb_take_win_promoted;
  wire [CW_TCM_BANKS-1:0] arb_scrub_promoted_free;
  wire [CW_TCM_BANKS-1:0] arb_take_scrub_promoted;
  wire [CW_TCM_BANKS-1:0] arb_free_data;
  wire [CW_TCM_BANKS-1:0] arb_take_data;
  wire [CW_TCM_BANKS-1:0] arb_free_fetch;
  wire [CW_TCM_BANKS-1:0] arb_take_fetch;
  wire [CW_TCM_BANKS-1:0] arb_free_win;
  wire [CW_TCM_BANKS-1:0] arb_take_win_low;
  wire [CW_TCM_BANKS-1:0] arb_free_scrub;
  wire [CW_TCM_BANKS-1:0] arb_take_scrub_low;

  assign arb_win_promoted   = arb_win_wait_q == CW_TCM_WAIT_LIMIT;
  assign arb_scrub_promoted = arb_scrub_wait_q == CW_TCM_WAIT_LIMIT;

  // bank of each request
  genvar bank;
  generate
    for (bank = 0; bank < CW_TCM_BANKS; bank = bank + 1) begin : gen_bank
      assign arb_unwind_hit[bank] = unwind_bank == bank;
      assign arb_win_hit[bank] = win_bank == bank;
      assign arb_scrub_hit[bank] = scrub_bank == bank;
    end
  endgenerate

  // the halves are disjoint in split mode, so each bank sees at most one data port and one fetch
  // port, and only port 0 feeds the undo log
  assign arb_data0_room = ~data0_rmw | undo_ready;
  assign arb_data_req = ({CW_TCM_BANKS{data0_valid & arb_data0_room}} & data0_route)
      | ({CW_TCM_BANKS{data1_valid}} & data1_route);
  assign arb_fetch_req = ({CW_TCM_BANKS{fetch0_valid}} & fetch0_route)
      | ({CW_TCM_BANKS{fetch1_valid}} & fetch1_route);

  // a merge write owns its bank in its slot, and unwind also waits for a read-modify-write in its
  // read stage, which would overwrite the restored word one cycle later
  // an injected window write closes its bank for one cycle, because forwarding would hide the
  // error from the next read
  assign arb_bank_open = {CW_TCM_BANKS{arb_open}} & ~merge_valid & ~inject_busy;
  assign arb_unwind_free = arb_bank_open & ~rmw_busy;
  assign arb_take_unwind = arb_unwind_free & {CW_TCM_BANKS{unwind_valid}} & arb_unwind_hit;

  // priority chain per bank
  assign arb_promoted_free = arb_bank_open & ~arb_take_unwind;
  assign arb_take_win_promoted = arb_promoted_free & arb_win_claim_q;
  assign arb_scrub_promoted_free = arb_promoted_free & ~arb_take_win_promoted;
  assign arb_take_scrub_promoted = arb_scrub_promoted_free &
      {CW_TCM_BANKS{arb_scrub_promoted & scrub_valid}} & arb_scrub_hit;

  assign arb_free_data = arb_scrub_promoted_free & ~arb_take_scrub_promoted;
  assign arb_take_data = arb_free_data & arb_data_req;

  assign arb_free_fetch = arb_free_data & ~arb_take_data;
  assign arb_take_fetch = arb_free_fetch & arb_fetch_req;

  assign arb_free_win = arb_free_fetch & ~arb_take_fetch;
  assign arb_take_win_low = arb_free_win & {CW_TCM_BANKS{win_valid}} & arb_win_hit;

  assign arb_free_scrub = arb_free_win & ~arb_take_win_low;
  assign arb_take_scrub_low = arb_free_scrub & {CW_TCM_BANKS{scrub_valid}} & arb_scrub_hit;

  assign sel_unwind = arb_take_unwind;
  assign sel_data = arb_take_data;
  assign sel_fetch = arb_take_fetch;
  assign sel_win = arb_take_win_promoted | arb_take_win_low;
  assign sel_scrub = arb_take_scrub_promoted | arb_take_scrub_low;

  // readies do not depend on the requester's own valid, and a refused
  // request is taken at once without a bank
  assign unwind_ready = |(arb_unwind_hit & arb_unwind_free);
  assign data0_ready = data0_refuse ? arb_open : (|(data0_route & arb_free_data) & arb_data0_room);
  assign data1_ready = (CW_HAS_SPLIT != 0) &
      (data1_refuse ? arb_open : |(data1_route & arb_free_data));
  assign fetch0_ready = fetch0_refuse ? arb_open : |(fetch0_route & arb_free_fetch);
  assign fetch1_ready = (CW_HAS_SPLIT != 0) &
      (fetch1_refuse ? arb_open : |(fetch1_route & arb_free_fetch));
  assign win_ready = |(arb_win_hit & (arb_win_promoted ? arb_promoted_free : arb_free_win));
  assign scrub_ready = |(arb_scrub_hit &
      (arb_scrub_promoted ? arb_scrub_promoted_free : arb_free_scrub));

  // An aged window request takes its bank through a claim flop set one cycle ahead, which keeps
  // the APB slave's request flops off every core ready. The claim equals the aged request because
  // the window holds its request until it is accepted.
  assign arb_win_aging = win_valid & ~win_ready & (arb_win_wait_q >= WAIT_BEFORE_AGED);

  // waiting time of the two low-priority requesters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_win_wait_q   <= {CW_TCM_WAIT_W{1'b0}};
      arb_scrub_wait_q <= {CW_TCM_WAIT_W{1'b0}};
      arb_win_claim_q  <= {CW_TCM_BANKS{1'b0}};
    end else begin
      arb_win_claim_q <= {CW_TCM_BANKS{arb_win_aging}} & arb_win_hit;

      if (!win_valid || win_ready) begin
        arb_win_wait_q <= {CW_TCM_WAIT_W{1'b0}};
      end else if (!arb_win_promoted) begin
        arb_win_wait_q <= arb_win_wait_q + 1'b1;
      end

      if (!scrub_valid || scrub_ready) begin
        arb_scrub_wait_q <= {CW_TCM_WAIT_W{1'b0}};
      end else if (!arb_scrub_promoted) begin
        arb_scrub_wait_q <= arb_scrub_wait_q + 1'b1;
      end
    end
  end

endmodule
