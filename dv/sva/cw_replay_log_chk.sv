module cw_replay_log_chk (
    clk,
    rst_n,
    cfg_active,
    tail,
    vpos,
    end_pos,
    stored,
    pend,
    halt,
    record,
    write,
    fetch,
    remain,
    high,
    full,
    free_valid,
    free_pos,
    replay_start,
    replay_stop,
    replay_from,
    replay_active,
    event_valid,
    read_valid,
    replay_end,
    mismatch,
    err_corr,
    err_uncorr
);

  parameter DEPTH = 64;
  parameter HIGH = 62;
  parameter POS_W = 7;
  parameter PEND_W = 4;

  localparam [POS_W-1:0] POS_DEPTH = DEPTH;
  localparam [POS_W-1:0] POS_HIGH = HIGH;

  input wire clk;
  input wire rst_n;
  input wire cfg_active;
  input wire [POS_W-1:0] tail;
  input wire [POS_W-1:0] vpos;
  input wire [POS_W-1:0] end_pos;
  input wire [POS_W-1:0] stored;
  input wire [PEND_W-1:0] pend;
  input wire halt;
  input wire record;
  input wire write;
  input wire [POS_W-1:0] fetch;
  input wire [POS_W-1:0] remain;
  input wire high;
  input wire full;
  input wire free_valid;
  input wire [POS_W-1:0] free_pos;
  input wire replay_start;
  input wire replay_stop;
  input wire [POS_W-1:0] replay_from;
  input wire replay_active;
  input wire event_valid;
  input wire read_valid;
  input wire replay_end;
  input wire mismatch;
  input wire err_corr;
  input wire err_uncorr;

  wire [POS_W-1:0] end_offset = end_pos - tail;
  wire [POS_W-1:0] vpos_offset = vpos - tail;
  wire [POS_W-1:0] fetch_offset = fetch - tail;
  wire [POS_W-1:0] free_offset = free_pos - tail;
  wire [POS_W-1:0] from_offset = replay_from - tail;
  wire [  POS_W:0] reserved = {1'b0, stored} + $countones(pend);

  // occupancy and reservations
  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored == end_offset);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= POS_DEPTH);
  a_no_reserve_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= {1'b0, POS_DEPTH});
  a_high :
  assert property (@(posedge clk) disable iff (!rst_n) high == (reserved >= {1'b0, POS_HIGH}));
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (reserved >= {1'b0, POS_DEPTH - 1'b1}));
  a_no_reserve_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halt |=> !pend[0]);
  a_halt_ends_at_rewind :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_start && cfg_active && !replay_stop |=> !halt);
  a_split_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_active |=> !high && !replay_active);

  // positions
  a_vpos_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) vpos_offset <= end_offset);
  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_offset <= vpos_offset);
  a_start_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start && cfg_active |-> from_offset <= end_offset);
  a_fetch_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active |-> fetch_offset <= end_offset);
  a_remain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active |-> remain <= end_offset);

  // recording appends after the last replayed entry and never during replay
  a_record_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) record |-> vpos == end_pos);
  a_no_write_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && replay_active));
  a_write_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> $past(record));

  // presentation and outcome
  a_present_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid || read_valid |-> replay_active);
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_end && mismatch));
  a_outcome_stops :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end || mismatch |-> !replay_active);
  a_err_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(err_corr && err_uncorr));

  // a stop ends replay, and a start in the same cycle neither activates it nor restarts recording
  a_stop_ends_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_stop |=> !replay_active && !event_valid && !read_valid);
  a_stop_keeps_halt :
  assert property (@(posedge clk) disable iff (!rst_n) replay_stop && halt |=> halt);

endmodule

bind cw_replay_log cw_replay_log_chk #(
    .DEPTH (DEPTH),
    .HIGH  (HIGH),
    .POS_W (POS_W),
    .PEND_W(PEND_W)
) u_replay_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_active(cfg_active),
    .tail(tail_q),
    .vpos(vpos_q),
    .end_pos(end_q),
    .stored(stored_q),
    .pend(pend_q),
    .halt(halt_q),
    .record(record),
    .write(write_q),
    .fetch(fetch_q),
    .remain(remain_q),
    .high(high),
    .full(full),
    .free_valid(free_valid),
    .free_pos(free_pos),
    .replay_start(replay_start),
    .replay_stop(replay_stop),
    .replay_from(replay_from),
    .replay_active(replay_active),
    .event_valid(event_valid),
    .read_valid(read_valid),
    .replay_end(replay_end),
    .mismatch(mismatch),
    .err_corr(err_corr),
    .err_uncorr(err_uncorr)
);
