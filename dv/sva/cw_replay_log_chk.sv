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
    err_uncorr,
    fetch_pending,
    stream_valid,
    stream_clear,
    push,
    push_pos,
    push_step,
    push_value,
    push_kind,
    push_cause,
    read_load,
    event_load,
    take_read,
    take_event,
    read_step,
    read_value,
    event_step,
    event_kind,
    event_cause
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_recovery.vh"

  parameter DEPTH = 64;
  parameter HIGH = 62;
  parameter POS_W = 7;
  parameter PEND_W = 4;

  localparam [POS_W-1:0] POS_DEPTH = DEPTH;
  localparam [POS_W-1:0] POS_HIGH = HIGH;
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam SHADOW_N = 3;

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
  input wire fetch_pending;
  input wire [1:0] stream_valid;
  input wire stream_clear;
  input wire push;
  input wire [POS_W-1:0] push_pos;
  input wire [CW_STEP_W-1:0] push_step;
  input wire [CW_XLEN-1:0] push_value;
  input wire [CW_RLOG_KIND_W-1:0] push_kind;
  input wire [CW_CAUSE_W-1:0] push_cause;
  input wire read_load;
  input wire event_load;
  input wire take_read;
  input wire take_event;
  input wire [CW_STEP_W-1:0] read_step;
  input wire [CW_XLEN-1:0] read_value;
  input wire [CW_STEP_W-1:0] event_step;
  input wire [CW_REPLAY_KIND_W-1:0] event_kind;
  input wire [CW_CAUSE_W-1:0] event_cause;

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

  // prefetch stream shadow, oldest first, where each slot takes the oldest entry of its own kind
  wire [1:0] stream_count = {1'b0, stream_valid[0]} + {1'b0, stream_valid[1]};
  wire start = cfg_active && replay_start && !replay_stop;

  reg [1:0] shadow_count;
  reg [CW_RLOG_KIND_W-1:0] shadow_kind[SHADOW_N];
  reg [CW_CAUSE_W-1:0] shadow_cause[SHADOW_N];
  reg [CW_STEP_W-1:0] shadow_step[SHADOW_N];
  reg [CW_XLEN-1:0] shadow_value[SHADOW_N];
  reg [POS_W-1:0] next_pos;

  reg has_read;
  reg has_event;
  reg [1:0] oldest_read;
  reg [1:0] oldest_event;
  reg [1:0] kept;
  reg [1:0] count_next;
  reg [CW_RLOG_KIND_W-1:0] kind_next[SHADOW_N];
  reg [CW_CAUSE_W-1:0] cause_next[SHADOW_N];
  reg [CW_STEP_W-1:0] step_next[SHADOW_N];
  reg [CW_XLEN-1:0] value_next[SHADOW_N];
  integer index;

  always @(*) begin
    has_read = 1'b0;
    has_event = 1'b0;
    oldest_read = 2'd0;
    oldest_event = 2'd0;
    for (index = SHADOW_N - 1; index >= 0; index = index - 1) begin
      if (index < shadow_count) begin
        if (shadow_kind[index] == CW_RLOG_READ) begin
          has_read = 1'b1;
          oldest_read = index[1:0];
        end else begin
          has_event = 1'b1;
          oldest_event = index[1:0];
        end
      end
    end

    kept = 2'd0;
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      kind_next[index]  = shadow_kind[index];
      cause_next[index] = shadow_cause[index];
      step_next[index]  = shadow_step[index];
      value_next[index] = shadow_value[index];
    end
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      if (index < shadow_count && !(read_load && has_read && index[1:0] == oldest_read) &&
          !(event_load && has_event && index[1:0] == oldest_event)) begin
        kind_next[kept] = shadow_kind[index];
        cause_next[kept] = shadow_cause[index];
        step_next[kept] = shadow_step[index];
        value_next[kept] = shadow_value[index];
        kept = kept + 2'd1;
      end
    end
    count_next = kept;
    if (push && kept != SHADOW_N[1:0]) begin
      kind_next[kept] = push_kind;
      cause_next[kept] = push_cause;
      step_next[kept] = push_step;
      value_next[kept] = push_value;
      count_next = kept + 2'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= 2'd0;
      next_pos <= {POS_W{1'b0}};
    end else begin
      shadow_count <= stream_clear ? 2'd0 : count_next;
      if (start) begin
        next_pos <= replay_from;
      end else if (push && !stream_clear) begin
        next_pos <= push_pos + POS_ONE;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      shadow_kind[index]  <= kind_next[index];
      shadow_cause[index] <= cause_next[index];
      shadow_step[index]  <= step_next[index];
      shadow_value[index] <= value_next[index];
    end
  end

  // what a load moves into each slot
  reg [CW_STEP_W+CW_XLEN-1:0] read_expect;
  reg [CW_STEP_W+CW_REPLAY_KIND_W+CW_CAUSE_W-1:0] event_expect;

  always @(posedge clk) begin
    read_expect <= {shadow_step[oldest_read], shadow_value[oldest_read]};
    event_expect <= {
      shadow_step[oldest_event],
      (shadow_kind[oldest_event] == CW_RLOG_DEBUG) ? CW_REPLAY_DEBUG : CW_REPLAY_IRQ,
      shadow_cause[oldest_event]
    };
  end

  // prefetch stream
  a_stream_packed :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid != 2'b10);
  a_stream_fetch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) stream_count + {1'b0, fetch_pending} <= 2'd2);
  a_stream_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> stream_valid != 2'b11);
  a_stream_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read_load && !stream_clear |-> has_read);
  a_stream_event_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) event_load && !stream_clear |-> has_event);
  a_stream_count :
  assert property (@(posedge clk) disable iff (!rst_n) stream_count == shadow_count);
  a_stream_log_order :
  assert property (@(posedge clk) disable iff (!rst_n) push && !stream_clear |-> push_pos == next_pos);
  a_stream_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_load && !stream_clear |=> read_valid && {read_step, read_value} == read_expect);
  a_stream_event_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_load && !stream_clear |=> event_valid && {event_step, event_kind, event_cause} == event_expect);

  // a presented entry stays until the core takes it
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !take_read && !stream_clear |=> read_valid && $stable(
      {read_step, read_value}
  ));
  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !take_event && !stream_clear |=> event_valid && $stable(
      {event_step, event_kind, event_cause}
  ));

  c_replay_stream_full :
  cover property (@(posedge clk) disable iff (!rst_n) stream_valid == 2'b11);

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
    .err_uncorr(err_uncorr),
    .fetch_pending(fetch_pending_q),
    .stream_valid(stream_valid_q),
    .stream_clear(start || stop),
    .push(push),
    .push_pos(fetch_pos_q),
    .push_step(dec_entry[SE_STEP_LSB+:CW_STEP_W]),
    .push_value(dec_entry[SE_VALUE_LSB+:CW_XLEN]),
    .push_kind(dec_entry[SE_KIND_LSB+:CW_RLOG_KIND_W]),
    .push_cause(dec_entry[SE_CAUSE_LSB+:CW_CAUSE_W]),
    .read_load(read_load0 || read_load1),
    .event_load(event_load0 || event_load1),
    .take_read(take_read),
    .take_event(take_event),
    .read_step(read_step_q),
    .read_value(read_value),
    .event_step(event_step),
    .event_kind(event_kind),
    .event_cause(event_cause)
);
