module cw_undo_log (
    clk,
    rst_n,
    cfg_active,
    app_valid,
    app_addr,
    app_data,
    app_ready,
    head,
    high,
    free_valid,
    free_pos,
    unwind_start,
    unwind_stop,
    unwind_to,
    unwind_busy,
    unwind_done,
    tcm_valid,
    tcm_addr,
    tcm_data,
    tcm_ready,
    err_corr,
    err_uncorr,
    ret_valid,
    fwd_mark,
    fwd_third,
    fwd_donor_event,
    fwd_pos,
    fwd_suspect
);

  `include "cw_params.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  parameter DEPTH = CW_UNDO_DEPTH;
  parameter HIGH = CW_UNDO_HIGH;
  parameter POS_W = CW_UNDO_POS_W;
  parameter TRIPLE = 1;

  localparam INDEX_W = POS_W - 1;
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [POS_W-1:0] POS_DEPTH = DEPTH;
  localparam [POS_W-1:0] POS_HIGH = HIGH;

  // a store accepted by the tcm now and the one accepted last cycle are not yet counted
  localparam [POS_W-1:0] POS_ROOM_IDLE = DEPTH - 2;
  localparam [POS_W-1:0] POS_ROOM_BUSY = DEPTH - 3;

  // entry layout: two codewords, the address one zero-extended to a full data word
  localparam CHECK_W = CW_TCM_CHECK_W;
  localparam DATA_LSB = 0;
  localparam DATA_CHECK_LSB = DATA_LSB + CW_TCM_DATA_W;
  localparam ADDR_LSB = DATA_CHECK_LSB + CHECK_W;
  localparam ADDR_CHECK_LSB = ADDR_LSB + CW_TCM_WORD_ADDR_W;
  localparam ENTRY_W = ADDR_CHECK_LSB + CHECK_W;
  localparam ADDR_PAD_W = CW_TCM_DATA_W - CW_TCM_WORD_ADDR_W;

  // the position and the codeword select are folded into the check bits
  localparam FOLD_W = POS_W + 1;

  localparam QUEUE_W = CW_TCM_WORD_ADDR_W + CW_TCM_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_active;

  // dtcm old-data tap
  input wire app_valid;
  input wire [CW_TCM_WORD_ADDR_W-1:0] app_addr;
  input wire [CW_TCM_DATA_W-1:0] app_data;
  output wire app_ready;

  // positions
  output wire [POS_W-1:0] head;
  output wire high;
  input wire free_valid;
  input wire [POS_W-1:0] free_pos;

  // unwind
  input wire unwind_start;
  input wire unwind_stop;
  input wire [POS_W-1:0] unwind_to;
  output wire unwind_busy;
  output wire unwind_done;

  // dtcm unwind port
  output wire tcm_valid;
  output wire [CW_TCM_WORD_ADDR_W-1:0] tcm_addr;
  output wire [CW_TCM_DATA_W-1:0] tcm_data;
  input wire tcm_ready;

  output reg err_corr;
  output reg err_uncorr;

  // position of a forward recovery point
  input wire ret_valid;
  input wire fwd_mark;
  input wire fwd_third;
  input wire fwd_donor_event;
  output wire [POS_W-1:0] fwd_pos;
  output wire fwd_suspect;

  reg alive_q;
  reg active_q;
  reg [POS_W-1:0] head_q;
  reg [POS_W-1:0] tail_q;
  reg [POS_W-1:0] count_q;
  reg high_q;

  reg busy_q;
  reg done_q;
  reg [POS_W-1:0] target_q;
  reg [POS_W-1:0] read_end_q;
  reg read_pending_q;
  reg [POS_W-1:0] read_pos_q;
  reg stopped_q;

  reg [1:0] queue_valid_q;
  reg [QUEUE_W-1:0] queue0_q;
  reg [QUEUE_W-1:0] queue1_q;

  wire [ENTRY_W-1:0] ram_wdata;
  wire [ENTRY_W-1:0] ram_rdata;
  wire [CHECK_W-1:0] enc_data_check;
  wire [CHECK_W-1:0] enc_addr_check;
  wire [CW_TCM_DATA_W-1:0] dec_data;
  wire [CW_TCM_DATA_W-1:0] dec_addr_word;
  wire dec_data_single;
  wire dec_data_double;
  wire dec_addr_single;
  wire dec_addr_double;

  // append
  wire app_room = app_valid ? (count_q <= POS_ROOM_BUSY) : (count_q <= POS_ROOM_IDLE);
  wire app_write = cfg_active && app_valid && !busy_q && (count_q != POS_DEPTH);

  // The ready reads a copy of the mode flag, which keeps the flag's island-wide fanout off the
  // tcm ready path. The flag changes only in boot hold, where the log is empty and idle and the
  // ready is high in either mode.
  assign app_ready = alive_q && (!active_q || (!busy_q && !unwind_start && app_room));

  // unwind reads, at most two entries queued or in flight ahead of the tcm
  wire queue_pop = queue_valid_q[0] && tcm_ready;
  wire [1:0] queue_count = {1'b0, queue_valid_q[0]} + {1'b0, queue_valid_q[1]};
  wire [1:0] queue_after = queue_count - {1'b0, queue_pop} + {1'b0, read_pending_q};
  wire read_more = busy_q && (read_end_q != target_q);
  wire read_issue = read_more && !stopped_q && (queue_after <= 2'd1);
  wire [POS_W-1:0] read_pos = read_end_q - POS_ONE;

  wire ram_en = app_write || read_issue;
  wire [INDEX_W-1:0] ram_addr = app_write ? head_q[INDEX_W-1:0] : read_pos[INDEX_W-1:0];

  wire unwind_finish = busy_q && !stopped_q && !read_more && !read_pending_q &&
      (queue_valid_q == 2'b00);

  // encode
  cw_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_enc_data (
      .enc_data (app_data),
      .enc_addr ({1'b0, head_q}),
      .enc_check(enc_data_check)
  );

  cw_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_enc_addr (
      .enc_data ({{ADDR_PAD_W{1'b0}}, app_addr}),
      .enc_addr ({1'b1, head_q}),
      .enc_check(enc_addr_check)
  );

  assign ram_wdata = {enc_addr_check, app_addr, enc_data_check, app_data};

  cw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(app_write),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // decode
  /* verilator lint_off PINCONNECTEMPTY */
  cw_secded_dec #(
      .ADDR_W(FOLD_W)
  ) u_dec_data (
      .dec_code({ram_rdata[DATA_CHECK_LSB+:CHECK_W], ram_rdata[DATA_LSB+:CW_TCM_DATA_W]}),
      .dec_addr({1'b0, read_pos_q}),
      .dec_data(dec_data),
      .dec_single(dec_data_single),
      .dec_double(dec_data_double),
      .dec_syndrome()
  );

  cw_secded_dec #(
      .ADDR_W(FOLD_W)
  ) u_dec_addr (
      .dec_code({
        ram_rdata[ADDR_CHECK_LSB+:CHECK_W],
        {ADDR_PAD_W{1'b0}},
        ram_rdata[ADDR_LSB+:CW_TCM_WORD_ADDR_W]
      }),
      .dec_addr({1'b1, read_pos_q}),
      .dec_data(dec_addr_word),
      .dec_single(dec_addr_single),
      .dec_double(dec_addr_double),
      .dec_syndrome()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a correction that lands in the zero padding is a multi-bit error
  wire dec_addr_pad_hit = |dec_addr_word[CW_TCM_DATA_W-1:CW_TCM_WORD_ADDR_W];
  wire dec_uncorr = dec_data_double || dec_addr_double || dec_addr_pad_hit;
  wire dec_corr = !dec_uncorr && (dec_data_single || dec_addr_single);
  wire [QUEUE_W-1:0] dec_entry = {dec_addr_word[CW_TCM_WORD_ADDR_W-1:0], dec_data};

  // an uncorrectable entry is not written back, because its address cannot be trusted
  wire queue_push = read_pending_q && !dec_uncorr;

  // a stop ends the unwind at an entry boundary, where the write presented to the tcm stays until
  // it is taken and later entries are dropped
  // the log then stays busy with its head unchanged until reset
  wire stop_now = busy_q && !stopped_q && unwind_stop;

  // positions and occupancy, an append in the start cycle is unwound with the rest
  wire [POS_W-1:0] head_next = unwind_finish ? target_q : (app_write ? head_q + POS_ONE : head_q);
  wire [POS_W-1:0] tail_next = free_valid ? free_pos : tail_q;
  wire [POS_W-1:0] count_next = head_next - tail_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q  <= 1'b0;
      active_q <= 1'b0;
      head_q   <= {POS_W{1'b0}};
      tail_q   <= {POS_W{1'b0}};
      count_q  <= {POS_W{1'b0}};
      high_q   <= 1'b0;
    end else begin
      alive_q  <= 1'b1;
      active_q <= cfg_active;
      head_q   <= head_next;
      tail_q   <= tail_next;
      count_q  <= count_next;
      high_q   <= cfg_active && (count_next >= POS_HIGH);
    end
  end

  // unwind control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      target_q <= {POS_W{1'b0}};
      read_end_q <= {POS_W{1'b0}};
      read_pending_q <= 1'b0;
      read_pos_q <= {POS_W{1'b0}};
      stopped_q <= 1'b0;
    end else begin
      done_q <= unwind_finish;
      if (unwind_start && !busy_q && !unwind_stop) begin
        busy_q <= 1'b1;
        target_q <= unwind_to;
        read_end_q <= head_next;
      end else if (unwind_finish) begin
        busy_q <= 1'b0;
      end else if (stop_now) begin
        stopped_q <= 1'b1;
      end else if (read_issue) begin
        read_end_q <= read_pos;
      end
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_pos_q <= read_pos;
      end
    end
  end

  // write-back queue, entry 0 drives the tcm port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= 2'b00;
      queue0_q <= {QUEUE_W{1'b0}};
      queue1_q <= {QUEUE_W{1'b0}};
    end else if (unwind_stop || stopped_q) begin
      queue_valid_q <= {1'b0, queue_valid_q[0] && !queue_pop};
    end else begin
      case ({
        queue_push, queue_pop
      })
        2'b10: begin
          if (queue_valid_q[0]) begin
            queue_valid_q[1] <= 1'b1;
            queue1_q <= dec_entry;
          end else begin
            queue_valid_q[0] <= 1'b1;
            queue0_q <= dec_entry;
          end
        end
        2'b01: begin
          queue_valid_q <= {1'b0, queue_valid_q[1]};
          queue0_q <= queue1_q;
        end
        2'b11: begin
          if (queue_valid_q[1]) begin
            queue0_q <= queue1_q;
            queue1_q <= dec_entry;
          end else begin
            queue0_q <= dec_entry;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // error reports, none for an entry read after the stop cycle
  wire read_taken = read_pending_q && !stopped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_corr   <= 1'b0;
      err_uncorr <= 1'b0;
    end else begin
      err_corr   <= read_taken && dec_corr;
      err_uncorr <= read_taken && dec_uncorr;
    end
  end

  // forward recovery point
  // an entry lands two cycles after its store was accepted, one cycle after a store retires and
  // one cycle before an amo does, so only the entries of the recovery cycle and the one after it
  // depend on the retire port
  generate
    if (TRIPLE != 0) begin : g_forward
      localparam HIST = 4;
      localparam RET_HIST = 5;

      reg [POS_W-1:0] hist_head_q[0:HIST-1];
      reg [HIST-1:0] hist_app_q;
      reg [RET_HIST-1:0] hist_ret_q;
      reg [POS_W-1:0] base_q;
      reg app_first_q;
      reg app_second_q;
      reg ret_before_q;
      wire entry_first;
      wire entry_second;

      integer age;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (age = 0; age < HIST; age = age + 1) begin
            hist_head_q[age] <= {POS_W{1'b0}};
          end
          hist_app_q <= {HIST{1'b0}};
          hist_ret_q <= {RET_HIST{1'b0}};
        end else begin
          hist_head_q[0] <= head_q;
          for (age = 1; age < HIST; age = age + 1) begin
            hist_head_q[age] <= hist_head_q[age-1];
          end
          hist_app_q <= {hist_app_q[HIST-2:0], app_write};
          hist_ret_q <= {hist_ret_q[RET_HIST-2:0], ret_valid};
        end
      end

      // recovery cycle four cycles before the mark after a main/checker alarm, two after a
      // third-core alarm
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_q <= {POS_W{1'b0}};
          app_first_q <= 1'b0;
          app_second_q <= 1'b0;
          ret_before_q <= 1'b0;
        end else if (fwd_mark) begin
          base_q <= fwd_third ? hist_head_q[1] : hist_head_q[3];
          app_first_q <= fwd_third ? hist_app_q[1] : hist_app_q[3];
          app_second_q <= fwd_third ? hist_app_q[0] : hist_app_q[2];
          ret_before_q <= fwd_third ? hist_ret_q[2] : hist_ret_q[4];
        end
      end

      assign entry_first = app_first_q && ret_before_q;
      assign entry_second = app_second_q && fwd_donor_event;
      assign fwd_pos = base_q + {{(POS_W - 1) {1'b0}}, entry_first} +
          {{(POS_W - 1) {1'b0}}, entry_second};
      assign fwd_suspect = entry_first || entry_second;
    end else begin : g_no_forward
      assign fwd_pos = {POS_W{1'b0}};
      assign fwd_suspect = 1'b0;

      wire unused_forward = &{1'b0, ret_valid, fwd_mark, fwd_third, fwd_donor_event};
    end
  endgenerate

  // the tap lands two cycles after the store was performed, which can be the boundary cycle,
  // so the head latched there counts an append in the same cycle
  assign head = app_write ? head_q + POS_ONE : head_q;
  assign high = high_q;
  assign unwind_busy = busy_q;
  assign unwind_done = done_q;
  assign tcm_valid = queue_valid_q[0];
  assign tcm_addr = queue0_q[CW_TCM_DATA_W+:CW_TCM_WORD_ADDR_W];
  assign tcm_data = queue0_q[CW_TCM_DATA_W-1:0];

endmodule
