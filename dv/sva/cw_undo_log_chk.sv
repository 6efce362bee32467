module cw_undo_log_chk (
    clk,
    rst_n,
    cfg_active,
    app_valid,
    app_ready,
    app_write,
    head,
    head_q,
    tail,
    count,
    high,
    free_valid,
    free_pos,
    unwind_start,
    unwind_stop,
    stopped,
    unwind_to,
    unwind_target,
    unwind_busy,
    unwind_done,
    tcm_valid,
    tcm_addr,
    tcm_data,
    tcm_ready,
    err_corr,
    err_uncorr,
    read_pending,
    queue_valid,
    queue_push,
    queue_entry,
    fwd_mark,
    fwd_pos,
    fwd_suspect
);

  `include "cw_params.vh"

  parameter DEPTH = 256;
  parameter HIGH = 254;
  parameter POS_W = 9;

  localparam [POS_W-1:0] POS_DEPTH = DEPTH;
  localparam [POS_W-1:0] POS_HIGH = HIGH;
  localparam QUEUE_W = CW_TCM_WORD_ADDR_W + CW_TCM_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_active;
  input wire app_valid;
  input wire app_ready;
  input wire app_write;
  input wire [POS_W-1:0] head;
  input wire [POS_W-1:0] head_q;
  input wire [POS_W-1:0] tail;
  input wire [POS_W-1:0] count;
  input wire high;
  input wire free_valid;
  input wire [POS_W-1:0] free_pos;
  input wire unwind_start;
  input wire unwind_stop;
  input wire stopped;
  input wire [POS_W-1:0] unwind_to;
  input wire [POS_W-1:0] unwind_target;
  input wire unwind_busy;
  input wire unwind_done;
  input wire tcm_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] tcm_addr;
  input wire [CW_TCM_DATA_W-1:0] tcm_data;
  input wire tcm_ready;
  input wire err_corr;
  input wire err_uncorr;
  input wire read_pending;
  input wire [1:0] queue_valid;
  input wire queue_push;
  input wire [QUEUE_W-1:0] queue_entry;
  input wire fwd_mark;
  input wire [POS_W-1:0] fwd_pos;
  input wire fwd_suspect;

  reg marked_q;

  // bit n is set once the sample n cycles back lies in the last reset or after it. a $past
  // deeper than one cycle is qualified by its bit, so that a sample from before a one-cycle
  // reset reads as zero, as after a longer reset.
  localparam HISTORY = 2;
  reg [HISTORY:1] history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= {{(HISTORY - 1) {1'b0}}, 1'b1};
    end else begin
      history_q <= {history_q[HISTORY-1:1], 1'b1};
    end
  end

  // from a forward mark until the next unwind starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= 1'b0;
    end else if (unwind_start) begin
      marked_q <= 1'b0;
    end else if (fwd_mark) begin
      marked_q <= 1'b1;
    end
  end

  wire [POS_W-1:0] fwd_offset = fwd_pos - tail;

  wire [POS_W-1:0] head_offset = head_q - tail;
  wire [POS_W-1:0] free_offset = free_pos - tail;
  wire [POS_W-1:0] unwind_offset = unwind_to - tail;

  // occupancy, the head output counts an append in the same cycle
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) head == head_q + {{(POS_W - 1) {1'b0}}, app_write});
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == head_offset);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count <= POS_DEPTH);
  a_high :
  assert property (@(posedge clk) disable iff (!rst_n) high == (cfg_active && count >= POS_HIGH));

  // the tap appends two cycles after the tcm accepted the store
  a_append_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_active && app_valid |-> history_q[2] && $past(
      app_ready, 2
  ));
  a_no_append_while_unwinding :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_active && app_valid && unwind_busy));

  // positions from the rollback controller and the checkpoint engine
  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_offset <= head_offset);
  a_unwind_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_start |-> unwind_offset <= head_offset);
  a_unwind_idle_start :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_start |-> !unwind_busy);

  // unwind writes
  a_tcm_held :
  assert property (@(posedge clk) disable iff (!rst_n) tcm_valid && !tcm_ready |=> tcm_valid && $stable(
      {tcm_addr, tcm_data}
  ));
  a_tcm_only_unwinding :
  assert property (@(posedge clk) disable iff (!rst_n) tcm_valid |-> unwind_busy);
  a_done_at_target :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_done |-> !unwind_busy && head_q == unwind_target);

  a_err_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(err_corr && err_uncorr));

  // after a stop only the write presented in the stop cycle may still be taken
  a_stop_no_new_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unwind_stop || stopped) && !(tcm_valid && !tcm_ready) |=> !tcm_valid);
  a_stop_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |=> !unwind_done);
  a_stop_no_report :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |=> !err_corr && !err_uncorr);
  a_stop_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwind_start && unwind_stop && !unwind_busy |=> !unwind_busy);
  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> unwind_busy);

  // write-back queue shadow, oldest entry at the read pointer
  wire write_taken = tcm_valid && tcm_ready;
  wire queue_drop = unwind_stop || stopped;
  wire [1:0] queue_count = {1'b0, queue_valid[0]} + {1'b0, queue_valid[1]};

  reg [QUEUE_W-1:0] shadow_entry[4];
  reg [2:0] shadow_read;
  reg [2:0] shadow_write;
  wire [2:0] shadow_count = shadow_write - shadow_read;
  wire shadow_pop = write_taken && (shadow_count != 3'd0);

  // a stop keeps only the entry presented to the tcm
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read  <= 3'd0;
      shadow_write <= 3'd0;
    end else begin
      shadow_read <= shadow_read + {2'b00, shadow_pop};
      if (queue_drop) begin
        shadow_write <= shadow_read + {2'b00, shadow_count != 3'd0};
      end else if (queue_push) begin
        shadow_write <= shadow_write + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push && !queue_drop) begin
      shadow_entry[shadow_write[1:0]] <= queue_entry;
    end
  end

  // write-back queue
  a_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid != 2'b10);
  a_queue_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count + {1'b0, read_pending} <= 2'd2);
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_valid[1]);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) write_taken |-> shadow_count != 3'd0);
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, queue_count} == shadow_count);
  a_queue_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_drop |=> queue_count == $past(
      queue_count + {1'b0, queue_push} - {1'b0, write_taken}
  ));
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcm_valid |-> {tcm_addr, tcm_data} == shadow_entry[shadow_read[1:0]]);
  a_queue_push_busy :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> unwind_busy);
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) unwind_done |-> !tcm_valid && $past(
      !tcm_valid
  ));


  // a forward recovery point lies inside the log, and a conditional entry is one of the newest
  a_forward_in_log :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked_q && !unwind_busy |-> fwd_offset <= head_offset);
  a_forward_unwind_in_log :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked_q && unwind_start |-> (unwind_to - tail) <= head_offset);
  a_forward_mark_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_mark |-> !unwind_busy);
  a_forward_suspect_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked_q && fwd_suspect |-> fwd_offset != {POS_W{1'b0}});

endmodule

bind cw_undo_log cw_undo_log_chk #(
    .DEPTH(DEPTH),
    .HIGH (HIGH),
    .POS_W(POS_W)
) u_undo_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_active(cfg_active),
    .app_valid(app_valid),
    .app_ready(app_ready),
    .app_write(app_write),
    .head(head),
    .head_q(head_q),
    .tail(tail_q),
    .count(count_q),
    .high(high),
    .free_valid(free_valid),
    .free_pos(free_pos),
    .unwind_start(unwind_start),
    .unwind_stop(unwind_stop),
    .stopped(stopped_q),
    .unwind_to(unwind_to),
    .unwind_target(target_q),
    .unwind_busy(unwind_busy),
    .unwind_done(unwind_done),
    .tcm_valid(tcm_valid),
    .tcm_addr(tcm_addr),
    .tcm_data(tcm_data),
    .tcm_ready(tcm_ready),
    .err_corr(err_corr),
    .err_uncorr(err_uncorr),
    .read_pending(read_pending_q),
    .queue_valid(queue_valid_q),
    .queue_push(queue_push),
    .queue_entry(dec_entry),
    .fwd_mark(fwd_mark),
    .fwd_pos(fwd_pos),
    .fwd_suspect(fwd_suspect)
);
