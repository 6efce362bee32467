module cw_core_fetch (
    clk,
    rst_n,
    fetch_flush,
    fetch_enable,
    fetch_redirect,
    fetch_redirect_pc,
    fetch_priv,
    fetch_pmp_cfg,
    fetch_pmp_addr,
    fetch_pmp_mask,
    imem_req_valid,
    imem_req_addr,
    imem_req_ready,
    imem_rsp_valid,
    imem_rsp_data,
    imem_rsp_err,
    fd_ready,
    fd_valid,
    fd_pc,
    fd_insn,
    fd_compressed,
    fd_fault,
    fd_fault_upper,
    fetch_busy
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  localparam HALF_W = 16;
  localparam SLOT_W = 2;
  localparam DEPTH = 4;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] ISSUE_LIMIT = 3'd3;
  localparam [CW_XLEN-1:0] WORD_BYTES = 64'd8;
  localparam ITCM_PAGE_LSB = CW_TCM_OFFSET_W;
  localparam [CW_XLEN-1:ITCM_PAGE_LSB] ITCM_PAGE = {
    {(CW_XLEN - CW_ADDR_W) {1'b0}}, CW_ITCM_BASE[CW_ADDR_W-1:ITCM_PAGE_LSB]
  };

  input wire clk;
  input wire rst_n;
  input wire fetch_flush;
  input wire fetch_enable;
  input wire fetch_redirect;
  input wire [CW_XLEN-1:0] fetch_redirect_pc;
  input wire [CW_PRIV_W-1:0] fetch_priv;
  input wire [CW_PMP_CFG_ALL_W-1:0] fetch_pmp_cfg;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] fetch_pmp_addr;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] fetch_pmp_mask;

  output wire imem_req_valid;
  output wire [CW_ADDR_W-1:0] imem_req_addr;
  input wire imem_req_ready;
  input wire imem_rsp_valid;
  input wire [CW_XLEN-1:0] imem_rsp_data;
  input wire imem_rsp_err;

  input wire fd_ready;
  output reg fd_valid;
  output reg [CW_XLEN-1:0] fd_pc;
  output reg [CW_INSN_W-1:0] fd_insn;
  output reg fd_compressed;
  output reg fd_fault;
  output reg fd_fault_upper;
  output wire fetch_busy;

  // request register and in-flight tracking
  reg req_valid_q;
  reg [CW_XLEN-1:0] req_addr_q;
  reg req_live_q;
  reg s1_pend_q;
  reg s2_pend_q;
  reg s1_live_q;
  reg s1_local_q;
  reg s1_fault_lo_q;
  reg s1_fault_hi_q;
  reg s2_live_q;
  reg s2_local_q;
  reg s2_fault_lo_q;
  reg s2_fault_hi_q;
  reg [CW_XLEN-1:0] next_addr_q;
  reg stop_q;

  // word buffer
  reg [CW_XLEN-1:0] buf_data_q[0:DEPTH-1];
  reg [DEPTH-1:0] buf_fault_lo_q;
  reg [DEPTH-1:0] buf_fault_hi_q;
  reg [SLOT_W-1:0] buf_rd_q;
  reg [SLOT_W-1:0] buf_wr_q;
  reg [COUNT_W-1:0] buf_count_q;
  reg [1:0] half_q;
  reg [CW_XLEN-1:0] pc_q;

  // pmp on both halves of the pending request
  wire pmp_fault_lo;
  wire pmp_fault_hi;

  // Every output of the unit is connected, because OpenSTA crashes on an open output pin of a
  // kept unit instance when the port budgets are read off the island netlist.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pmp_read_fault_lo;
  wire pmp_write_fault_lo;
  wire pmp_read_fault_hi;
  wire pmp_write_fault_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_core_pmp u_pmp_lo (
      .pmp_cfg        (fetch_pmp_cfg),
      .pmp_addr       (fetch_pmp_addr),
      .pmp_mask       (fetch_pmp_mask),
      .chk_addr       ({req_addr_q[CW_XLEN-1:3], 3'b000}),
      .chk_size       (CW_SIZE_W32),
      .chk_priv       (fetch_priv),
      .chk_read_fault (pmp_read_fault_lo),
      .chk_write_fault(pmp_write_fault_lo),
      .chk_exec_fault (pmp_fault_lo)
  );

  cw_core_pmp u_pmp_hi (
      .pmp_cfg        (fetch_pmp_cfg),
      .pmp_addr       (fetch_pmp_addr),
      .pmp_mask       (fetch_pmp_mask),
      .chk_addr       ({req_addr_q[CW_XLEN-1:3], 3'b100}),
      .chk_size       (CW_SIZE_W32),
      .chk_priv       (fetch_priv),
      .chk_read_fault (pmp_read_fault_hi),
      .chk_write_fault(pmp_write_fault_hi),
      .chk_exec_fault (pmp_fault_hi)
  );

  // issue
  wire accept_now = req_valid_q && imem_req_ready;
  wire req_free = !req_valid_q || imem_req_ready;
  wire [COUNT_W-1:0] slots_used = buf_count_q + {2'd0, s1_live_q} + {2'd0, s2_live_q} +
      {2'd0, req_valid_q && req_live_q};
  wire [CW_XLEN-1:0] issue_addr = fetch_redirect ? {fetch_redirect_pc[CW_XLEN-1:3], 3'b000} :
      next_addr_q;
  wire out_of_range = (issue_addr[CW_XLEN-1:ITCM_PAGE_LSB] != ITCM_PAGE);
  wire can_issue = fetch_enable && (fetch_redirect || (!stop_q && slots_used <= ISSUE_LIMIT));
  wire issue_real = can_issue && req_free && !out_of_range;
  // a fetch outside the itcm sends no request and enters a faulting word in order
  wire issue_local = can_issue && !req_valid_q && out_of_range;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q <= {CW_XLEN{1'b0}};
      req_live_q <= 1'b0;
      s1_pend_q <= 1'b0;
      s2_pend_q <= 1'b0;
      s1_live_q <= 1'b0;
      s1_local_q <= 1'b0;
      s1_fault_lo_q <= 1'b0;
      s1_fault_hi_q <= 1'b0;
      s2_live_q <= 1'b0;
      s2_local_q <= 1'b0;
      s2_fault_lo_q <= 1'b0;
      s2_fault_hi_q <= 1'b0;
      next_addr_q <= {CW_XLEN{1'b0}};
      stop_q <= 1'b0;
    end else if (fetch_flush) begin
      req_valid_q <= 1'b0;
      req_addr_q <= {CW_XLEN{1'b0}};
      req_live_q <= 1'b0;
      s1_pend_q <= 1'b0;
      s2_pend_q <= 1'b0;
      s1_live_q <= 1'b0;
      s1_local_q <= 1'b0;
      s1_fault_lo_q <= 1'b0;
      s1_fault_hi_q <= 1'b0;
      s2_live_q <= 1'b0;
      s2_local_q <= 1'b0;
      s2_fault_lo_q <= 1'b0;
      s2_fault_hi_q <= 1'b0;
      next_addr_q <= {CW_XLEN{1'b0}};
      stop_q <= 1'b0;
    end else begin
      if (issue_real) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= issue_addr;
        req_live_q  <= 1'b1;
      end else if (accept_now) begin
        req_valid_q <= 1'b0;
        req_addr_q  <= {CW_XLEN{1'b0}};
        req_live_q  <= 1'b0;
      end else if (fetch_redirect) begin
        req_live_q <= 1'b0;
      end

      s1_pend_q <= accept_now;
      s2_pend_q <= s1_pend_q;
      s1_live_q <= (accept_now && req_live_q && !fetch_redirect) || issue_local;
      s1_local_q <= issue_local;
      s1_fault_lo_q <= issue_local || pmp_fault_lo;
      s1_fault_hi_q <= issue_local || pmp_fault_hi;
      s2_live_q <= s1_live_q && !fetch_redirect;
      s2_local_q <= s1_local_q;
      s2_fault_lo_q <= s1_fault_lo_q;
      s2_fault_hi_q <= s1_fault_hi_q;

      if (issue_real || issue_local) begin
        next_addr_q <= issue_addr + WORD_BYTES;
      end else if (fetch_redirect) begin
        next_addr_q <= issue_addr;
      end
      stop_q <= issue_local || (stop_q && !fetch_redirect);
    end
  end

  // extraction from the buffer head, a word arriving into an empty buffer is used at once
  wire push = s2_live_q && !fetch_redirect && (s2_local_q || imem_rsp_valid);
  wire [CW_XLEN-1:0] push_data = s2_local_q ? {CW_XLEN{1'b0}} : imem_rsp_data;
  wire push_err = !s2_local_q && imem_rsp_err;
  wire push_fault_lo = push_err || s2_fault_lo_q;
  wire push_fault_hi = push_err || s2_fault_hi_q;

  wire [SLOT_W-1:0] buf_next = buf_rd_q + 2'd1;
  wire head_from_push = (buf_count_q == 3'd0);
  wire next_from_push = (buf_count_q <= 3'd1);
  wire [COUNT_W-1:0] words_seen = buf_count_q + {2'd0, push};
  wire [CW_XLEN-1:0] head_word = head_from_push ? push_data : buf_data_q[buf_rd_q];
  wire head_fault_lo = head_from_push ? push_fault_lo : buf_fault_lo_q[buf_rd_q];
  wire head_fault_hi = head_from_push ? push_fault_hi : buf_fault_hi_q[buf_rd_q];
  wire [HALF_W-1:0] next_half = next_from_push ? push_data[HALF_W-1:0] :
      buf_data_q[buf_next][HALF_W-1:0];
  wire next_fault_lo = next_from_push ? push_fault_lo : buf_fault_lo_q[buf_next];
  wire [CW_XLEN+HALF_W-1:0] window = {next_half, head_word};
  wire [HALF_W-1:0] half_lo = window[half_q*HALF_W+:HALF_W];
  wire [HALF_W-1:0] half_hi = window[{1'b0, half_q}*HALF_W+HALF_W+:HALF_W];
  wire fault_lo = half_q[1] ? head_fault_hi : head_fault_lo;
  wire fault_hi = (half_q == 2'd3) ? next_fault_lo :
      ((half_q == 2'd0) ? head_fault_lo : head_fault_hi);
  wire is_wide = (half_lo[1:0] == 2'b11) && !fault_lo;
  wire need_next = is_wide && (half_q == 2'd3);
  wire available = (words_seen != 3'd0) && (!need_next || words_seen >= 3'd2);
  wire take = available && (!fd_valid || fd_ready) && !fetch_redirect;
  wire [2:0] half_sum = {1'b0, half_q} + (is_wide ? 3'd2 : 3'd1);
  wire pop = take && half_sum[2];

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DEPTH; k = k + 1) buf_data_q[k] <= {CW_XLEN{1'b0}};
      buf_fault_lo_q <= {DEPTH{1'b0}};
      buf_fault_hi_q <= {DEPTH{1'b0}};
      buf_rd_q <= {SLOT_W{1'b0}};
      buf_wr_q <= {SLOT_W{1'b0}};
      buf_count_q <= {COUNT_W{1'b0}};
      half_q <= 2'd0;
      pc_q <= {CW_XLEN{1'b0}};
    end else if (fetch_flush) begin
      for (k = 0; k < DEPTH; k = k + 1) buf_data_q[k] <= {CW_XLEN{1'b0}};
      buf_fault_lo_q <= {DEPTH{1'b0}};
      buf_fault_hi_q <= {DEPTH{1'b0}};
      buf_rd_q <= {SLOT_W{1'b0}};
      buf_wr_q <= {SLOT_W{1'b0}};
      buf_count_q <= {COUNT_W{1'b0}};
      half_q <= 2'd0;
      pc_q <= {CW_XLEN{1'b0}};
    end else if (fetch_redirect) begin
      buf_rd_q <= {SLOT_W{1'b0}};
      buf_wr_q <= {SLOT_W{1'b0}};
      buf_count_q <= {COUNT_W{1'b0}};
      half_q <= fetch_redirect_pc[2:1];
      pc_q <= fetch_redirect_pc;
    end else begin
      if (push) begin
        buf_data_q[buf_wr_q] <= push_data;
        buf_fault_lo_q[buf_wr_q] <= push_fault_lo;
        buf_fault_hi_q[buf_wr_q] <= push_fault_hi;
        buf_wr_q <= buf_wr_q + 2'd1;
      end
      if (pop) buf_rd_q <= buf_next;
      buf_count_q <= buf_count_q + {2'd0, push} - {2'd0, pop};
      if (take) begin
        half_q <= half_sum[1:0];
        pc_q   <= pc_q + (is_wide ? 64'd4 : 64'd2);
      end
    end
  end

  // decode register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_valid <= 1'b0;
      fd_pc <= {CW_XLEN{1'b0}};
      fd_insn <= {CW_INSN_W{1'b0}};
      fd_compressed <= 1'b0;
      fd_fault <= 1'b0;
      fd_fault_upper <= 1'b0;
    end else if (fetch_flush || fetch_redirect) begin
      fd_valid <= 1'b0;
      fd_pc <= {CW_XLEN{1'b0}};
      fd_insn <= {CW_INSN_W{1'b0}};
      fd_compressed <= 1'b0;
      fd_fault <= 1'b0;
      fd_fault_upper <= 1'b0;
    end else if (take) begin
      fd_valid <= 1'b1;
      fd_pc <= pc_q;
      fd_insn <= is_wide ? {half_hi, half_lo} : {{HALF_W{1'b0}}, half_lo};
      fd_compressed <= !is_wide;
      fd_fault <= fault_lo || (is_wide && fault_hi);
      fd_fault_upper <= !fault_lo && is_wide && fault_hi;
    end else if (fd_ready) begin
      fd_valid <= 1'b0;
    end
  end

  assign fetch_busy = req_valid_q || s1_pend_q || s2_pend_q;
  assign imem_req_valid = req_valid_q;
  assign imem_req_addr = req_valid_q ? req_addr_q[CW_ADDR_W-1:0] : {CW_ADDR_W{1'b0}};

endmodule
