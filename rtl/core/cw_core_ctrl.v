module cw_core_ctrl (
    clk,
    rst_n,
    ctl_halt,
    ctl_flush,
    ctl_input_hold,
    ckpt_req,
    ckpt_freeze,
    irq_ext,
    irq_timer,
    irq_soft,
    debug_req,
    replay_active,
    replay_event_valid,
    replay_event_step,
    replay_event_kind,
    replay_event_cause,
    csr_pc,
    csr_priv,
    csr_debug_mode,
    csr_mstatus_mie,
    csr_mie,
    csr_step,
    csr_step_plus_one,
    csr_booted,
    fetch_busy,
    fd_valid,
    fd_fault,
    dec_rs1,
    dec_rs2,
    dec_rs1_use,
    dec_rs2_use,
    d_predict_taken,
    d_predict_pc,
    de_valid,
    de_rd,
    de_rd_we,
    de_late,
    de_rs1,
    de_rs2,
    de_rs1_use,
    de_rs2_use,
    e_md_ready,
    e_mispredict,
    e_correct_pc,
    em_valid,
    em_rd,
    em_rd_we,
    em_late,
    em_accepted,
    m_exc,
    m_load_tcm,
    m_write_tcm,
    m_dev,
    m_outside,
    lsu_free,
    lsu_m_accept,
    lsu_w_pending,
    lsu_dev_free,
    lsu_dev_busy,
    lsu_busy,
    dmem_req_ready,
    mw_valid,
    mw_rd,
    mw_rd_we,
    mw_late,
    mw_wfi,
    mw_dev,
    w_done,
    w_rf_write,
    w_trap_blocked,
    w_input_held,
    flush_w,
    w_target,
    fetch_enable,
    fetch_redirect,
    fetch_redirect_pc,
    redirect_q,
    d_move,
    d_predict,
    e_live,
    e_late_wait,
    e_move,
    m_move,
    m_convert,
    take_kind,
    take_cause,
    irq_wake,
    ckpt_boundary,
    stat_idle
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_halt;
  input wire ctl_flush;
  input wire ctl_input_hold;
  input wire ckpt_req;
  input wire ckpt_freeze;

  // trap sources
  input wire irq_ext;
  input wire irq_timer;
  input wire irq_soft;
  input wire debug_req;
  input wire replay_active;
  input wire replay_event_valid;
  input wire [CW_STEP_W-1:0] replay_event_step;
  input wire [CW_REPLAY_KIND_W-1:0] replay_event_kind;
  input wire [CW_CAUSE_W-1:0] replay_event_cause;

  // architectural state
  input wire [CW_XLEN-1:0] csr_pc;
  input wire [CW_PRIV_W-1:0] csr_priv;
  input wire csr_debug_mode;
  input wire csr_mstatus_mie;
  input wire [CW_XLEN-1:0] csr_mie;
  input wire [CW_STEP_W-1:0] csr_step;
  input wire [CW_STEP_W-1:0] csr_step_plus_one;
  input wire csr_booted;

  // fetch and decode
  input wire fetch_busy;
  input wire fd_valid;
  input wire fd_fault;
  input wire [CW_REG_IDX_W-1:0] dec_rs1;
  input wire [CW_REG_IDX_W-1:0] dec_rs2;
  input wire dec_rs1_use;
  input wire dec_rs2_use;
  input wire d_predict_taken;
  input wire [CW_XLEN-1:0] d_predict_pc;

  // execute
  input wire de_valid;
  input wire [CW_REG_IDX_W-1:0] de_rd;
  input wire de_rd_we;
  input wire de_late;
  input wire [CW_REG_IDX_W-1:0] de_rs1;
  input wire [CW_REG_IDX_W-1:0] de_rs2;
  input wire de_rs1_use;
  input wire de_rs2_use;
  input wire e_md_ready;
  input wire e_mispredict;
  input wire [CW_XLEN-1:0] e_correct_pc;

  // memory
  input wire em_valid;
  input wire [CW_REG_IDX_W-1:0] em_rd;
  input wire em_rd_we;
  input wire em_late;
  input wire em_accepted;
  input wire m_exc;
  input wire m_load_tcm;
  input wire m_write_tcm;
  input wire m_dev;
  input wire m_outside;
  input wire lsu_free;
  input wire lsu_m_accept;
  input wire lsu_w_pending;
  input wire lsu_dev_free;
  input wire lsu_dev_busy;
  input wire lsu_busy;
  input wire dmem_req_ready;

  // writeback
  input wire mw_valid;
  input wire [CW_REG_IDX_W-1:0] mw_rd;
  input wire mw_rd_we;
  input wire mw_late;
  input wire mw_wfi;
  input wire mw_dev;
  input wire w_done;
  input wire w_rf_write;
  input wire w_trap_blocked;
  input wire w_input_held;
  input wire flush_w;
  input wire [CW_XLEN-1:0] w_target;

  // fetch steering
  output wire fetch_enable;
  output wire fetch_redirect;
  output reg [CW_XLEN-1:0] fetch_redirect_pc;
  output reg redirect_q;

  // stage moves
  output wire d_move;
  output wire d_predict;
  output wire e_live;
  output wire e_late_wait;
  output wire e_move;
  output wire m_move;
  output wire m_convert;
  output reg [CW_TRAP_KIND_W-1:0] take_kind;
  output reg [CW_CAUSE_W-1:0] take_cause;

  // interrupts, checkpoint and status
  output wire irq_wake;
  output wire ckpt_boundary;
  output wire stat_idle;

  reg [CW_XLEN-1:0] redirect_pc_q;
  reg predict_q;
  reg [CW_XLEN-1:0] predict_pc_q;
  reg restart_q;
  reg stat_idle_q;

  // fetch redirect, oldest cause first
  wire restart_go = restart_q && !ctl_halt && csr_booted;

  assign fetch_enable   = !ctl_halt && (!restart_q || csr_booted);
  assign fetch_redirect = flush_w || restart_go || redirect_q || predict_q;

  always @(*) begin
    if (flush_w) fetch_redirect_pc = w_target;
    else if (restart_go) fetch_redirect_pc = csr_pc;
    else if (redirect_q) fetch_redirect_pc = redirect_pc_q;
    else fetch_redirect_pc = predict_pc_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b1;
    end else if (ctl_flush) begin
      restart_q <= 1'b1;
    end else if (restart_go) begin
      restart_q <= 1'b0;
    end
  end

  // load-use and late-result hazards
  assign e_live = de_valid && !redirect_q;

  // a late result may still be in writeback when its consumer leaves decode, and execute then
  // waits for it
  // keep these terms as expressions rather than functions, because a continuous assignment that
  // calls a function is not re-evaluated when a signal read inside it changes
  wire e_late_rd = e_live && de_rd_we && de_late;
  wire m_late_rd = em_valid && em_rd_we && em_late;
  wire m_early_rd = em_valid && em_rd_we && !em_late;
  wire w_late_rd = mw_valid && mw_rd_we && mw_late && !w_rf_write;

  wire d_rs1_hazard = dec_rs1_use && (dec_rs1 != 5'd0) &&
      ((e_late_rd && de_rd == dec_rs1) || (m_late_rd && em_rd == dec_rs1));
  wire d_rs2_hazard = dec_rs2_use && (dec_rs2 != 5'd0) &&
      ((e_late_rd && de_rd == dec_rs2) || (m_late_rd && em_rd == dec_rs2));
  wire d_hazard = !fd_fault && (d_rs1_hazard || d_rs2_hazard);

  wire e_rs1_late_wait = de_rs1_use && (de_rs1 != 5'd0) && w_late_rd && mw_rd == de_rs1 &&
      !(m_early_rd && em_rd == de_rs1);
  wire e_rs2_late_wait = de_rs2_use && (de_rs2 != 5'd0) && w_late_rd && mw_rd == de_rs2 &&
      !(m_early_rd && em_rd == de_rs2);
  assign e_late_wait = e_rs1_late_wait || e_rs2_late_wait;

  // stage moves
  wire trap_block = ckpt_freeze || ckpt_req || ctl_halt;
  wire w_accept = !mw_valid || w_done;
  wire m_accept = !em_valid || m_move || m_convert;
  wire e_accept = !e_live || e_move;
  wire m_replay_hold;

  assign e_move = e_live && m_accept && e_md_ready && !e_late_wait && !ckpt_freeze && !flush_w &&
      !m_convert;
  assign d_move = fd_valid && e_accept && !d_hazard && !ckpt_freeze && !ctl_halt && !flush_w &&
      !m_convert && !redirect_q && !predict_q;

  // static prediction: jal and backward branches are taken, the redirect is registered
  assign d_predict = d_move && d_predict_taken;

  // during a checkpoint freeze only instructions that finish in one writeback cycle leave memory
  reg m_can_move;
  always @(*) begin
    if (m_exc) m_can_move = !trap_block;
    else if (m_load_tcm) m_can_move = (em_accepted || lsu_m_accept) && !ckpt_freeze;
    else if (m_write_tcm) m_can_move = lsu_free && !ckpt_freeze;
    else if (m_dev) m_can_move = lsu_dev_free && !ckpt_freeze;
    else if (m_outside) m_can_move = !ckpt_freeze;
    else m_can_move = 1'b1;
  end

  // interrupt and debug request selection
  wire [CW_XLEN-1:0] mip_live = {
    {(CW_XLEN - CW_IRQ_BIT_EXT - 1) {1'b0}}, irq_ext, 3'b000, irq_timer, 3'b000, irq_soft, 3'b000
  };
  wire [CW_XLEN-1:0] irq_pending = mip_live & csr_mie;
  wire irq_enabled = (csr_priv == CW_PRIV_U || csr_mstatus_mie) && !csr_debug_mode;
  wire live_debug = debug_req && !csr_debug_mode;
  wire live_take = !replay_active && !ctl_input_hold &&
      (live_debug || (irq_enabled && (irq_pending != {CW_XLEN{1'b0}})));
  wire replay_step_hit = w_done ? (replay_event_step == csr_step_plus_one) :
      (replay_event_step == csr_step);
  wire replay_take = replay_active && replay_event_valid && replay_step_hit;

  assign irq_wake = (irq_pending != {CW_XLEN{1'b0}}) || live_debug || replay_active;

  always @(*) begin
    if (replay_active) begin
      take_kind = (replay_event_kind == CW_REPLAY_DEBUG) ? CW_TRAP_DEBUG : CW_TRAP_INTERRUPT;
      take_cause = (replay_event_kind == CW_REPLAY_DEBUG) ? CW_DEBUG_CAUSE_HALTREQ :
          replay_event_cause;
    end else if (live_debug) begin
      take_kind  = CW_TRAP_DEBUG;
      take_cause = CW_DEBUG_CAUSE_HALTREQ;
    end else begin
      take_kind = CW_TRAP_INTERRUPT;
      if (irq_pending[CW_IRQ_BIT_EXT]) take_cause = CW_IRQ_EXT_M;
      else if (irq_pending[CW_IRQ_BIT_SOFT]) take_cause = CW_IRQ_SOFT_M;
      else take_cause = CW_IRQ_TIMER_M;
    end
  end

  assign m_convert = em_valid && w_accept && !flush_w && !trap_block && !lsu_dev_busy &&
      (live_take || replay_take);
  // an instruction due for a replayed trap never retires, it waits until the trap can be taken
  assign m_replay_hold = replay_take;
  assign m_move = em_valid && !m_convert && w_accept && !flush_w && m_can_move && !m_replay_hold;

  // branch redirect and prediction registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_q <= 1'b0;
      redirect_pc_q <= {CW_XLEN{1'b0}};
    end else if (ctl_flush || flush_w || m_convert) begin
      redirect_q <= 1'b0;
      redirect_pc_q <= {CW_XLEN{1'b0}};
    end else begin
      redirect_q <= e_move && e_mispredict;
      redirect_pc_q <= (e_move && e_mispredict) ? e_correct_pc : {CW_XLEN{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_q <= 1'b0;
      predict_pc_q <= {CW_XLEN{1'b0}};
    end else if (ctl_flush || flush_w || m_convert || (e_move && e_mispredict) || !d_predict) begin
      predict_q <= 1'b0;
      predict_pc_q <= {CW_XLEN{1'b0}};
    end else begin
      predict_q <= 1'b1;
      predict_pc_q <= d_predict_pc;
    end
  end

  // checkpoint boundary
  // memory is not frozen yet in the request cycle, and only a trap or a replay hold keeps its
  // instruction there
  wire m_frozen_kind = m_exc || m_replay_hold || (ckpt_freeze && (m_outside || m_load_tcm));
  wire w_outside = mw_dev || mw_wfi || w_input_held || (lsu_w_pending && !dmem_req_ready);

  assign ckpt_boundary = mw_valid ? (!w_done && (w_outside || w_trap_blocked)) :
      (!em_valid || m_frozen_kind);

  // idle: no memory traffic in flight and nothing left that can complete, so a flush is safe
  wire traffic = fetch_busy || lsu_busy;
  wire w_settled = !mw_valid || ((mw_wfi || w_input_held) && !w_done) || w_trap_blocked;
  wire w_stuck = mw_valid && !w_done && w_settled;
  wire m_settled = em_valid ? (((m_exc || m_replay_hold) && trap_block) || w_stuck) :
      (!de_valid || (e_late_wait && w_stuck));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_idle_q <= 1'b0;
    end else if (ctl_flush) begin
      stat_idle_q <= 1'b0;
    end else begin
      stat_idle_q <= !traffic && w_settled && m_settled;
    end
  end

  assign stat_idle = stat_idle_q;

endmodule
