module cw_replay_log (
    clk,
    rst_n,
    cfg_active,
    ret_valid,
    ret_step,
    ret_input_read,
    ret_trap_kind,
    ret_trap_cause,
    rb_start,
    vfy_valid,
    vfy_step,
    vfy_insn,
    vfy_input_read,
    vfy_trap_kind,
    vfy_trap_cause,
    vfy_rd_data,
    high,
    full,
    vpos,
    free_valid,
    free_pos,
    replay_start,
    replay_stop,
    replay_from,
    replay_step,
    replay_horizon,
    replay_active,
    replay_last,
    event_valid,
    event_step,
    event_kind,
    event_cause,
    read_valid,
    read_value,
    replay_end,
    mismatch,
    err_corr,
    err_uncorr
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  parameter DEPTH = CW_REPLAY_DEPTH;
  parameter HIGH = CW_REPLAY_HIGH;
  parameter POS_W = CW_REPLAY_POS_W;

  localparam INDEX_W = POS_W - 1;
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [POS_W-1:0] POS_DEPTH = DEPTH;
  localparam [POS_W-1:0] POS_HIGH = HIGH;
  localparam [CW_STEP_W-1:0] STEP_ONE = 1;

  // an event retired in cycle t reaches the verified stream in cycle t+4
  localparam PEND_W = CW_ALARM_LATENCY;
  localparam PEND_COUNT_W = 3;

  // entry layout: three codewords, step, read value and a short kind and cause word
  localparam CHECK_W = CW_TCM_CHECK_W;
  localparam WORD_W = CW_TCM_DATA_W;
  localparam META_KIND_LSB = 0;
  localparam META_CAUSE_LSB = META_KIND_LSB + CW_RLOG_KIND_W;
  localparam META_W = META_CAUSE_LSB + CW_CAUSE_W;
  localparam META_PAD_W = WORD_W - META_W;
  localparam STEP_LSB = 0;
  localparam STEP_CHECK_LSB = STEP_LSB + CW_STEP_W;
  localparam VALUE_LSB = STEP_CHECK_LSB + CHECK_W;
  localparam VALUE_CHECK_LSB = VALUE_LSB + CW_XLEN;
  localparam META_LSB = VALUE_CHECK_LSB + CHECK_W;
  localparam META_CHECK_LSB = META_LSB + META_W;
  localparam ENTRY_W = META_CHECK_LSB + CHECK_W;

  // the position and the codeword index are folded into the check bits
  localparam WORD_SEL_W = 2;
  localparam FOLD_W = WORD_SEL_W + POS_W;
  localparam [WORD_SEL_W-1:0] SEL_STEP = 2'd0;
  localparam [WORD_SEL_W-1:0] SEL_VALUE = 2'd1;
  localparam [WORD_SEL_W-1:0] SEL_META = 2'd2;

  // decoded entry in the prefetch stream
  localparam SE_CAUSE_LSB = 0;
  localparam SE_KIND_LSB = SE_CAUSE_LSB + CW_CAUSE_W;
  localparam SE_VALUE_LSB = SE_KIND_LSB + CW_RLOG_KIND_W;
  localparam SE_STEP_LSB = SE_VALUE_LSB + CW_XLEN;
  localparam SE_W = SE_STEP_LSB + CW_STEP_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_active;

  // main core retire port, undelayed
  input wire ret_valid;
  input wire [CW_STEP_W-1:0] ret_step;
  input wire ret_input_read;
  input wire [CW_TRAP_KIND_W-1:0] ret_trap_kind;
  input wire [CW_CAUSE_W-1:0] ret_trap_cause;

  input wire rb_start;

  // verified stream
  input wire vfy_valid;
  input wire [CW_STEP_W-1:0] vfy_step;
  input wire [CW_INSN_W-1:0] vfy_insn;
  input wire vfy_input_read;
  input wire [CW_TRAP_KIND_W-1:0] vfy_trap_kind;
  input wire [CW_CAUSE_W-1:0] vfy_trap_cause;
  input wire [CW_XLEN-1:0] vfy_rd_data;

  // occupancy and positions
  output reg high;
  output reg full;
  output wire [POS_W-1:0] vpos;
  input wire free_valid;
  input wire [POS_W-1:0] free_pos;

  // replay control
  input wire replay_start;
  input wire replay_stop;
  input wire [POS_W-1:0] replay_from;
  input wire [CW_STEP_W-1:0] replay_step;
  input wire [CW_STEP_W-1:0] replay_horizon;

  // to the main core
  output wire replay_active;
  output wire replay_last;
  output wire event_valid;
  output wire [CW_STEP_W-1:0] event_step;
  output wire [CW_REPLAY_KIND_W-1:0] event_kind;
  output wire [CW_CAUSE_W-1:0] event_cause;
  output wire read_valid;
  output wire [CW_XLEN-1:0] read_value;

  output reg replay_end;
  output reg mismatch;
  output reg err_corr;
  output reg err_uncorr;

  // positions
  reg [POS_W-1:0] tail_q;
  reg [POS_W-1:0] vpos_q;
  reg [POS_W-1:0] end_q;
  reg [POS_W-1:0] stored_q;
  reg [PEND_W-1:0] pend_q;
  reg halt_q;

  // write stage
  reg write_q;
  reg [POS_W-1:0] write_pos_q;
  reg [CW_STEP_W-1:0] write_step_q;
  reg [CW_XLEN-1:0] write_value_q;
  reg [META_W-1:0] write_meta_q;

  // replay state
  reg active_q;
  reg start_check_q;
  reg start_lost_q;
  reg lost_q;
  reg [CW_STEP_W-1:0] horizon_last_q;
  reg last_q;
  reg [POS_W-1:0] remain_q;
  reg [POS_W-1:0] fetch_q;
  reg fetch_pending_q;
  reg [POS_W-1:0] fetch_pos_q;
  reg [1:0] stream_valid_q;
  reg [SE_W-1:0] stream0_q;
  reg [SE_W-1:0] stream1_q;
  reg read_valid_q;
  reg [CW_STEP_W-1:0] read_step_q;
  reg [CW_XLEN-1:0] read_value_q;
  reg event_valid_q;
  reg [CW_STEP_W-1:0] event_step_q;
  reg [CW_REPLAY_KIND_W-1:0] event_kind_q;
  reg [CW_CAUSE_W-1:0] event_cause_q;

  // event classes on the retire port and the verified stream
  wire ret_read = ret_valid && ret_input_read && (ret_trap_kind == CW_TRAP_NONE);
  wire ret_irq = ret_valid && (ret_trap_kind == CW_TRAP_INTERRUPT);
  wire ret_debug = ret_valid && (ret_trap_kind == CW_TRAP_DEBUG) &&
      (ret_trap_cause == CW_DEBUG_CAUSE_HALTREQ);
  wire ret_event = ret_read || ret_irq || ret_debug;

  wire vfy_read = vfy_valid && vfy_input_read && (vfy_trap_kind == CW_TRAP_NONE);
  wire vfy_irq = vfy_valid && (vfy_trap_kind == CW_TRAP_INTERRUPT);
  wire vfy_debug = vfy_valid && (vfy_trap_kind == CW_TRAP_DEBUG) &&
      (vfy_trap_cause == CW_DEBUG_CAUSE_HALTREQ);
  wire vfy_event = cfg_active && (vfy_read || vfy_irq || vfy_debug);

  // events retired outside replay reserve an entry and carry the mark to the verified stream,
  // where marked events are written and replayed ones only advance vpos, so the horizon rule
  // needs no step compare on either stream
  // events that drain from the halted core after the alarm are already discarded, so nothing
  // is reserved from the alarm until the log is rewound
  wire reserve = cfg_active && ret_event && !active_q && !rb_start && !halt_q;
  wire [PEND_W-1:0] pend_next = rb_start ? {PEND_W{1'b0}} : {pend_q[PEND_W-2:0], reserve};
  wire record = vfy_event && pend_q[PEND_W-1] && (stored_q != POS_DEPTH);
  wire lost = vfy_event && pend_q[PEND_W-1] && (stored_q == POS_DEPTH);
  wire pass = vfy_event && !pend_q[PEND_W-1] && (vpos_q != end_q);

  // replay start, never in or after an escalation
  wire start = cfg_active && replay_start && !replay_stop;
  wire start_at_horizon = replay_step >= replay_horizon;

  // consumption of presented entries
  wire read_hit = read_valid_q && (read_step_q == ret_step);
  wire read_due = read_valid_q && (read_step_q <= ret_step);
  wire event_hit = event_valid_q && (event_step_q == ret_step);
  wire event_due = event_valid_q && (event_step_q <= ret_step);
  wire event_same = (event_kind_q == CW_REPLAY_DEBUG) ? ret_debug :
      (ret_irq && (ret_trap_cause == event_cause_q));
  wire take_read = active_q && ret_read && read_hit;
  wire take_event = active_q && event_hit && event_same;
  wire take = take_read || take_event;
  wire stray = active_q && ret_valid &&
      ((ret_event && !take) || (read_due && !take_read) || (event_due && !take_event));

  // horizon
  wire at_horizon = active_q && ret_valid && (ret_step == horizon_last_q);
  wire [POS_W-1:0] remain_after = remain_q - {{(POS_W - 1) {1'b0}}, take};
  wire remain_none = remain_q == {POS_W{1'b0}};
  wire end_next = (at_horizon && !stray && (remain_after == {POS_W{1'b0}})) ||
      (start_check_q && remain_none && !start_lost_q);
  wire mismatch_next = stray || (at_horizon && (remain_after != {POS_W{1'b0}})) ||
      (start_check_q && !remain_none) || start_lost_q;
  wire stop = rb_start || replay_stop || end_next || mismatch_next;

  // prefetch from the start cycle on, a read that lands after replay stopped is dropped,
  // which keeps the mismatch compare off the ram enable
  wire push = fetch_pending_q && active_q;
  wire [1:0] stream_count = {1'b0, stream_valid_q[0]} + {1'b0, stream_valid_q[1]};
  wire fetch_room = (stream_count + {1'b0, fetch_pending_q}) <= 2'd1;
  wire [POS_W-1:0] fetch_from = start ? replay_from : fetch_q;
  wire fetch_left = start ? (end_q != replay_from) : (active_q && (fetch_q != end_q));
  wire fetch_issue = fetch_left && (start || fetch_room) && !write_q;

  wire ram_en = write_q || fetch_issue;
  wire [INDEX_W-1:0] ram_addr = write_q ? write_pos_q[INDEX_W-1:0] : fetch_from[INDEX_W-1:0];
  wire [ENTRY_W-1:0] ram_wdata;
  wire [ENTRY_W-1:0] ram_rdata;

  // encode
  wire [CHECK_W-1:0] enc_step_check;
  wire [CHECK_W-1:0] enc_value_check;
  wire [CHECK_W-1:0] enc_meta_check;

  cw_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_enc_step (
      .enc_data (write_step_q),
      .enc_addr ({SEL_STEP, write_pos_q}),
      .enc_check(enc_step_check)
  );

  cw_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_enc_value (
      .enc_data (write_value_q),
      .enc_addr ({SEL_VALUE, write_pos_q}),
      .enc_check(enc_value_check)
  );

  cw_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_enc_meta (
      .enc_data ({{META_PAD_W{1'b0}}, write_meta_q}),
      .enc_addr ({SEL_META, write_pos_q}),
      .enc_check(enc_meta_check)
  );

  assign ram_wdata = {
    enc_meta_check, write_meta_q, enc_value_check, write_value_q, enc_step_check, write_step_q
  };

  cw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(write_q),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // decode
  wire [WORD_W-1:0] dec_step;
  wire [WORD_W-1:0] dec_value;
  wire [WORD_W-1:0] dec_meta;
  wire dec_step_single;
  wire dec_step_double;
  wire dec_value_single;
  wire dec_value_double;
  wire dec_meta_single;
  wire dec_meta_double;

  /* verilator lint_off PINCONNECTEMPTY */
  cw_secded_dec #(
      .ADDR_W(FOLD_W)
  ) u_dec_step (
      .dec_code({ram_rdata[STEP_CHECK_LSB+:CHECK_W], ram_rdata[STEP_LSB+:CW_STEP_W]}),
      .dec_addr({SEL_STEP, fetch_pos_q}),
      .dec_data(dec_step),
      .dec_single(dec_step_single),
      .dec_double(dec_step_double),
      .dec_syndrome()
  );

  cw_secded_dec #(
      .ADDR_W(FOLD_W)
  ) u_dec_value (
      .dec_code({ram_rdata[VALUE_CHECK_LSB+:CHECK_W], ram_rdata[VALUE_LSB+:CW_XLEN]}),
      .dec_addr({SEL_VALUE, fetch_pos_q}),
      .dec_data(dec_value),
      .dec_single(dec_value_single),
      .dec_double(dec_value_double),
      .dec_syndrome()
  );

  cw_secded_dec #(
      .ADDR_W(FOLD_W)
  ) u_dec_meta (
      .dec_code({
        ram_rdata[META_CHECK_LSB+:CHECK_W], {META_PAD_W{1'b0}}, ram_rdata[META_LSB+:META_W]
      }),
      .dec_addr({SEL_META, fetch_pos_q}),
      .dec_data(dec_meta),
      .dec_single(dec_meta_single),
      .dec_double(dec_meta_double),
      .dec_syndrome()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a correction that lands in the zero padding is a multi-bit error
  wire dec_meta_pad_hit = |dec_meta[WORD_W-1:META_W];
  wire dec_uncorr = dec_step_double || dec_value_double || dec_meta_double || dec_meta_pad_hit;
  wire dec_corr = !dec_uncorr && (dec_step_single || dec_value_single || dec_meta_single);
  wire [SE_W-1:0] dec_entry = {
    dec_step,
    dec_value,
    dec_meta[META_KIND_LSB+:CW_RLOG_KIND_W],
    dec_meta[META_CAUSE_LSB+:CW_CAUSE_W]
  };

  // stream entries move to the read slot or the event slot, each slot taking
  // the oldest entry of its own kind, so a read never waits behind a trap entry
  wire stream0_read = stream0_q[SE_KIND_LSB+:CW_RLOG_KIND_W] == CW_RLOG_READ;
  wire stream1_read = stream1_q[SE_KIND_LSB+:CW_RLOG_KIND_W] == CW_RLOG_READ;
  wire read_free = !read_valid_q || take_read;
  wire event_free = !event_valid_q || take_event;
  wire read_load0 = stream_valid_q[0] && stream0_read && read_free;
  wire read_load1 = stream_valid_q[1] && stream1_read && !stream0_read && read_free;
  wire event_load0 = stream_valid_q[0] && !stream0_read && event_free;
  wire event_load1 = stream_valid_q[1] && !stream1_read && stream0_read && event_free;
  wire stream_keep0 = stream_valid_q[0] && !read_load0 && !event_load0;
  wire stream_keep1 = stream_valid_q[1] && !read_load1 && !event_load1;
  wire [CW_STEP_W-1:0] read_source_step = read_load0 ? stream0_q[SE_STEP_LSB+:CW_STEP_W] :
      stream1_q[SE_STEP_LSB+:CW_STEP_W];
  wire [CW_XLEN-1:0] read_source_value = read_load0 ? stream0_q[SE_VALUE_LSB+:CW_XLEN] :
      stream1_q[SE_VALUE_LSB+:CW_XLEN];
  wire [CW_STEP_W-1:0] event_source_step = event_load0 ? stream0_q[SE_STEP_LSB+:CW_STEP_W] :
      stream1_q[SE_STEP_LSB+:CW_STEP_W];
  wire [CW_RLOG_KIND_W-1:0] event_source_kind = event_load0 ?
      stream0_q[SE_KIND_LSB+:CW_RLOG_KIND_W] : stream1_q[SE_KIND_LSB+:CW_RLOG_KIND_W];
  wire [CW_CAUSE_W-1:0] event_source_cause = event_load0 ? stream0_q[SE_CAUSE_LSB+:CW_CAUSE_W] :
      stream1_q[SE_CAUSE_LSB+:CW_CAUSE_W];

  // positions, reservations and the write stage
  wire [POS_W-1:0] vpos_step = vpos_q + POS_ONE;
  wire [POS_W-1:0] tail_next = free_valid ? free_pos : tail_q;
  wire [POS_W-1:0] end_next_pos = record ? vpos_step : end_q;
  wire [POS_W-1:0] stored_next = end_next_pos - tail_next;
  reg [PEND_COUNT_W-1:0] pend_count;
  reg [POS_W-1:0] reserved_next;
  integer pend_index;

  always @(*) begin
    pend_count = {PEND_COUNT_W{1'b0}};
    for (pend_index = 0; pend_index < PEND_W; pend_index = pend_index + 1) begin
      pend_count = pend_count + {{(PEND_COUNT_W - 1) {1'b0}}, pend_next[pend_index]};
    end
    reserved_next = stored_next + {{(POS_W - PEND_COUNT_W) {1'b0}}, pend_count};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {POS_W{1'b0}};
      vpos_q <= {POS_W{1'b0}};
      end_q <= {POS_W{1'b0}};
      stored_q <= {POS_W{1'b0}};
      pend_q <= {PEND_W{1'b0}};
      halt_q <= 1'b0;
      high <= 1'b0;
      full <= 1'b0;
    end else begin
      tail_q <= tail_next;
      end_q <= end_next_pos;
      stored_q <= stored_next;
      pend_q <= pend_next;
      if (start) begin
        halt_q <= 1'b0;
      end else if (rb_start) begin
        halt_q <= 1'b1;
      end
      high <= reserved_next >= POS_HIGH;
      // one entry short of the depth, because an input read in writeback and an interrupt
      // entry in memory can both retire in the cycle after full was low
      full <= reserved_next >= POS_DEPTH - 1'b1;
      if (start) begin
        vpos_q <= replay_from;
      end else if (record || pass) begin
        vpos_q <= vpos_step;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      write_pos_q <= {POS_W{1'b0}};
      write_step_q <= {CW_STEP_W{1'b0}};
      write_value_q <= {CW_XLEN{1'b0}};
      write_meta_q <= {META_W{1'b0}};
    end else begin
      write_q <= record;
      if (record) begin
        write_pos_q  <= vpos_q;
        write_step_q <= vfy_step;
        if (vfy_read) begin
          write_value_q <= vfy_rd_data;
          write_meta_q  <= {{CW_CAUSE_W{1'b0}}, CW_RLOG_READ};
        end else if (vfy_irq) begin
          write_value_q <= {CW_XLEN{1'b0}};
          write_meta_q  <= {vfy_trap_cause, CW_RLOG_IRQ};
        end else begin
          write_value_q <= {CW_XLEN{1'b0}};
          write_meta_q  <= {{CW_CAUSE_W{1'b0}}, CW_RLOG_DEBUG};
        end
      end
    end
  end

  // replay control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      start_check_q <= 1'b0;
      start_lost_q <= 1'b0;
      lost_q <= 1'b0;
      horizon_last_q <= {CW_STEP_W{1'b0}};
      last_q <= 1'b0;
      remain_q <= {POS_W{1'b0}};
      fetch_q <= {POS_W{1'b0}};
      fetch_pending_q <= 1'b0;
      fetch_pos_q <= {POS_W{1'b0}};
      replay_end <= 1'b0;
      mismatch <= 1'b0;
    end else begin
      replay_end <= end_next;
      mismatch   <= mismatch_next;
      // an event dropped on a full log leaves the log short until the next validation, so a
      // replay from before it could not present it and fails at once
      if (lost) begin
        lost_q <= 1'b1;
      end else if (free_valid) begin
        lost_q <= 1'b0;
      end
      start_lost_q <= start && lost_q;
      if (start) begin
        active_q <= !start_at_horizon && !lost_q;
        start_check_q <= start_at_horizon;
        horizon_last_q <= replay_horizon - STEP_ONE;
        last_q <= replay_step == replay_horizon - STEP_ONE;
        remain_q <= end_q - replay_from;
      end else begin
        // whether the next retirement reaches the horizon is kept a cycle ahead, which keeps
        // the step compare off the hold path into the core
        if (ret_valid) begin
          last_q <= ret_step + STEP_ONE == horizon_last_q;
        end
        start_check_q <= 1'b0;
        remain_q <= remain_after;
        if (stop) begin
          active_q <= 1'b0;
        end
      end
      if (fetch_issue) begin
        fetch_q <= fetch_from + POS_ONE;
        fetch_pos_q <= fetch_from;
      end else if (start) begin
        fetch_q <= replay_from;
      end
      fetch_pending_q <= fetch_issue;
    end
  end

  // prefetch stream, two decoded entries in log order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 2'b00;
      stream0_q <= {SE_W{1'b0}};
      stream1_q <= {SE_W{1'b0}};
    end else if (start || stop) begin
      stream_valid_q <= 2'b00;
    end else if (stream_keep0) begin
      stream_valid_q <= {stream_keep1 || push, 1'b1};
      if (!stream_keep1) begin
        stream1_q <= dec_entry;
      end
    end else if (stream_keep1) begin
      stream_valid_q <= {push, 1'b1};
      stream0_q <= stream1_q;
      stream1_q <= dec_entry;
    end else begin
      stream_valid_q <= {1'b0, push};
      stream0_q <= dec_entry;
    end
  end

  // presented entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_step_q   <= {CW_STEP_W{1'b0}};
      read_value_q  <= {CW_XLEN{1'b0}};
      event_valid_q <= 1'b0;
      event_step_q  <= {CW_STEP_W{1'b0}};
      event_kind_q  <= CW_REPLAY_IRQ;
      event_cause_q <= {CW_CAUSE_W{1'b0}};
    end else if (start || stop) begin
      read_valid_q  <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      if (read_load0 || read_load1) begin
        read_valid_q <= 1'b1;
        read_step_q  <= read_source_step;
        read_value_q <= read_source_value;
      end else if (take_read) begin
        read_valid_q <= 1'b0;
      end
      if (event_load0 || event_load1) begin
        event_valid_q <= 1'b1;
        event_step_q  <= event_source_step;
        event_kind_q  <= (event_source_kind == CW_RLOG_DEBUG) ? CW_REPLAY_DEBUG : CW_REPLAY_IRQ;
        event_cause_q <= event_source_cause;
      end else if (take_event) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  // error reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_corr   <= 1'b0;
      err_uncorr <= 1'b0;
    end else begin
      err_corr   <= fetch_pending_q && dec_corr;
      err_uncorr <= fetch_pending_q && dec_uncorr;
    end
  end

  assign vpos = vpos_q;
  assign replay_active = active_q;
  assign replay_last = active_q && last_q;
  assign event_valid = event_valid_q;
  assign event_step = event_step_q;
  assign event_kind = event_kind_q;
  assign event_cause = event_cause_q;
  assign read_valid = read_valid_q;
  assign read_value = read_value_q;

  // input reads are recognized by the retire flag, the csr itself is not needed to replay them
  wire unused_vfy_insn = &{1'b0, vfy_insn};

endmodule
