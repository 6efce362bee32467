module cw_core_wb (
    clk,
    rst_n,
    ctl_halt,
    ctl_flush,
    ctl_input_hold,
    ckpt_freeze,
    m_move,
    m_convert,
    take_kind,
    take_cause,
    em_pc,
    em_next_pc,
    em_insn,
    em_exc,
    em_exc_kind,
    em_rd,
    em_rd_we,
    em_late,
    em_result,
    em_addr,
    em_store,
    em_size,
    em_unsigned,
    em_amo,
    em_lr,
    em_sc,
    em_got,
    em_data,
    em_err,
    em_csr,
    em_csr_op,
    em_csr_addr,
    em_csr_write,
    em_input_read,
    em_mret,
    em_dret,
    em_wfi,
    em_fencei,
    m_exc,
    m_exc_cause,
    m_exc_tval,
    m_load_tcm,
    m_write_tcm,
    m_dev,
    m_sc_ok,
    m_rsp,
    lsu_w_accept,
    lsu_w_read,
    lsu_rsp_live,
    dmem_rsp_rdata,
    dmem_rsp_err,
    dev_rsp_valid,
    dev_rsp_rdata,
    dev_rsp_err,
    irq_wake,
    replay_read_valid,
    replay_read_value,
    csr_rd_data,
    csr_trap_target,
    csr_mepc,
    csr_dpc,
    csr_step,
    mw_valid,
    mw_pc,
    mw_rd,
    mw_rd_we,
    mw_late,
    mw_addr,
    mw_dev,
    mw_wfi,
    mw_csr_addr,
    w_wait_rsp,
    w_done,
    w_retire,
    w_rf_write,
    w_value,
    w_target,
    w_trap_now,
    w_trap_kind,
    w_trap_cause,
    w_trap_tval,
    w_trap_blocked,
    w_input_held,
    w_lr_now,
    w_sc_now,
    w_mret,
    w_dret,
    flush_w,
    csr_wr_en,
    csr_write_data,
    csr_cycle_load,
    ret_valid,
    ret_pc,
    ret_insn,
    ret_step,
    ret_rd,
    ret_rd_we,
    ret_rd_data,
    ret_input_read,
    ret_trap_kind,
    ret_trap_cause,
    ret_trap_tval
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_halt;
  input wire ctl_flush;
  input wire ctl_input_hold;
  input wire ckpt_freeze;

  // instruction leaving memory, or the trap that replaces it
  input wire m_move;
  input wire m_convert;
  input wire [CW_TRAP_KIND_W-1:0] take_kind;
  input wire [CW_CAUSE_W-1:0] take_cause;
  input wire [CW_XLEN-1:0] em_pc;
  input wire [CW_XLEN-1:0] em_next_pc;
  input wire [CW_INSN_W-1:0] em_insn;
  input wire em_exc;
  input wire [CW_TRAP_KIND_W-1:0] em_exc_kind;
  input wire [CW_REG_IDX_W-1:0] em_rd;
  input wire em_rd_we;
  input wire em_late;
  input wire [CW_XLEN-1:0] em_result;
  input wire [CW_XLEN-1:0] em_addr;
  input wire em_store;
  input wire [CW_SIZE_W-1:0] em_size;
  input wire em_unsigned;
  input wire em_amo;
  input wire em_lr;
  input wire em_sc;
  input wire em_got;
  input wire [CW_XLEN-1:0] em_data;
  input wire em_err;
  input wire em_csr;
  input wire [CW_CSR_OP_W-1:0] em_csr_op;
  input wire [CW_CSR_ADDR_W-1:0] em_csr_addr;
  input wire em_csr_write;
  input wire em_input_read;
  input wire em_mret;
  input wire em_dret;
  input wire em_wfi;
  input wire em_fencei;
  input wire m_exc;
  input wire [CW_CAUSE_W-1:0] m_exc_cause;
  input wire [CW_XLEN-1:0] m_exc_tval;
  input wire m_load_tcm;
  input wire m_write_tcm;
  input wire m_dev;
  input wire m_sc_ok;
  input wire m_rsp;

  // responses
  input wire lsu_w_accept;
  input wire lsu_w_read;
  input wire lsu_rsp_live;
  input wire [CW_XLEN-1:0] dmem_rsp_rdata;
  input wire dmem_rsp_err;
  input wire dev_rsp_valid;
  input wire [CW_XLEN-1:0] dev_rsp_rdata;
  input wire dev_rsp_err;

  // wake, replay and csr values
  input wire irq_wake;
  input wire replay_read_valid;
  input wire [CW_XLEN-1:0] replay_read_value;
  input wire [CW_XLEN-1:0] csr_rd_data;
  input wire [CW_XLEN-1:0] csr_trap_target;
  input wire [CW_XLEN-1:0] csr_mepc;
  input wire [CW_XLEN-1:0] csr_dpc;
  input wire [CW_STEP_W-1:0] csr_step;

  // writeback stage register
  output reg mw_valid;
  output reg [CW_XLEN-1:0] mw_pc;
  output reg [CW_REG_IDX_W-1:0] mw_rd;
  output reg mw_rd_we;
  output reg mw_late;
  output reg [CW_XLEN-1:0] mw_addr;
  output reg mw_dev;
  output reg mw_wfi;
  output reg [CW_CSR_ADDR_W-1:0] mw_csr_addr;

  // completion
  output wire w_wait_rsp;
  output wire w_done;
  output wire w_retire;
  output wire w_rf_write;
  output wire [CW_XLEN-1:0] w_value;
  output wire [CW_XLEN-1:0] w_target;
  output wire w_trap_now;
  output wire [CW_TRAP_KIND_W-1:0] w_trap_kind;
  output wire [CW_CAUSE_W-1:0] w_trap_cause;
  output wire [CW_XLEN-1:0] w_trap_tval;
  output wire w_trap_blocked;
  output wire w_input_held;
  output wire w_lr_now;
  output wire w_sc_now;
  output wire w_mret;
  output wire w_dret;
  output wire flush_w;
  output wire csr_wr_en;
  output reg [CW_XLEN-1:0] csr_write_data;
  output wire csr_cycle_load;

  // retire port
  output reg ret_valid;
  output reg [CW_XLEN-1:0] ret_pc;
  output reg [CW_INSN_W-1:0] ret_insn;
  output reg [CW_STEP_W-1:0] ret_step;
  output reg [CW_REG_IDX_W-1:0] ret_rd;
  output reg ret_rd_we;
  output reg [CW_XLEN-1:0] ret_rd_data;
  output reg ret_input_read;
  output reg [CW_TRAP_KIND_W-1:0] ret_trap_kind;
  output reg [CW_CAUSE_W-1:0] ret_trap_cause;
  output reg [CW_XLEN-1:0] ret_trap_tval;

  reg [CW_XLEN-1:0] mw_next_pc;
  reg [CW_INSN_W-1:0] mw_insn;
  reg mw_exc;
  reg [CW_TRAP_KIND_W-1:0] mw_exc_kind;
  reg [CW_CAUSE_W-1:0] mw_exc_cause;
  reg [CW_XLEN-1:0] mw_exc_tval;
  reg [CW_XLEN-1:0] mw_result;
  reg [CW_SIZE_W-1:0] mw_size;
  reg mw_unsigned;
  reg mw_load_tcm;
  reg mw_write_tcm;
  reg mw_amo;
  reg mw_amo_accepted;
  reg mw_lr;
  reg mw_sc;
  reg mw_sc_ok;
  reg mw_dev_write;
  reg mw_got;
  reg [CW_XLEN-1:0] mw_data;
  reg mw_err;
  reg mw_csr;
  reg [CW_CSR_OP_W-1:0] mw_csr_op;
  reg mw_csr_write;
  reg mw_input_read;
  reg mw_mret;
  reg mw_dret;
  reg mw_serialize;

  wire rsp_to_w;
  wire dev_rsp_to_w;
  wire [CW_XLEN-1:0] w_rsp_data;
  wire w_rsp_err;

  // load data alignment and extension
  function [CW_XLEN-1:0] load_extend;
    input [CW_XLEN-1:0] word;
    input [2:0] offset;
    input [CW_SIZE_W-1:0] size;
    input unsigned_load;
    reg [CW_XLEN-1:0] shifted;
    begin
      shifted = word >> {offset, 3'b000};
      case (size)
        CW_SIZE_B: load_extend = {{56{shifted[7] && !unsigned_load}}, shifted[7:0]};
        CW_SIZE_H: load_extend = {{48{shifted[15] && !unsigned_load}}, shifted[15:0]};
        CW_SIZE_W32: load_extend = {{32{shifted[31] && !unsigned_load}}, shifted[31:0]};
        default: load_extend = shifted;
      endcase
    end
  endfunction

  // memory to writeback
  wire m_into_w = m_move || m_convert;

  task clear_writeback_stage;
    begin
      mw_valid <= 1'b0;
      mw_pc <= {CW_XLEN{1'b0}};
      mw_next_pc <= {CW_XLEN{1'b0}};
      mw_insn <= {CW_INSN_W{1'b0}};
      mw_exc <= 1'b0;
      mw_exc_kind <= CW_TRAP_NONE;
      mw_exc_cause <= {CW_CAUSE_W{1'b0}};
      mw_exc_tval <= {CW_XLEN{1'b0}};
      mw_rd <= {CW_REG_IDX_W{1'b0}};
      mw_rd_we <= 1'b0;
      mw_late <= 1'b0;
      mw_result <= {CW_XLEN{1'b0}};
      mw_addr <= {CW_XLEN{1'b0}};
      mw_size <= {CW_SIZE_W{1'b0}};
      mw_unsigned <= 1'b0;
      mw_load_tcm <= 1'b0;
      mw_write_tcm <= 1'b0;
      mw_amo <= 1'b0;
      mw_amo_accepted <= 1'b0;
      mw_lr <= 1'b0;
      mw_sc <= 1'b0;
      mw_sc_ok <= 1'b0;
      mw_dev <= 1'b0;
      mw_dev_write <= 1'b0;
      mw_got <= 1'b0;
      mw_data <= {CW_XLEN{1'b0}};
      mw_err <= 1'b0;
      mw_csr <= 1'b0;
      mw_csr_op <= {CW_CSR_OP_W{1'b0}};
      mw_csr_addr <= {CW_CSR_ADDR_W{1'b0}};
      mw_csr_write <= 1'b0;
      mw_input_read <= 1'b0;
      mw_mret <= 1'b0;
      mw_dret <= 1'b0;
      mw_wfi <= 1'b0;
      mw_serialize <= 1'b0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_writeback_stage;
    end else if (ctl_flush) begin
      clear_writeback_stage;
    end else if ((flush_w || w_done) && !m_into_w) begin
      mw_valid <= 1'b0;
    end else if (m_into_w) begin
      mw_valid <= 1'b1;
      mw_pc <= em_pc;
      mw_next_pc <= em_next_pc;
      mw_insn <= m_convert ? {CW_INSN_W{1'b0}} : em_insn;
      mw_exc <= m_convert || m_exc;
      mw_exc_kind <= m_convert ? take_kind :
          (em_exc ? em_exc_kind : (m_exc ? CW_TRAP_EXCEPTION : CW_TRAP_NONE));
      mw_exc_cause <= m_convert ? take_cause : (m_exc ? m_exc_cause : {CW_CAUSE_W{1'b0}});
      mw_exc_tval <= (m_exc && !m_convert) ? m_exc_tval : {CW_XLEN{1'b0}};
      mw_rd <= em_rd;
      mw_rd_we <= em_rd_we && !m_exc && !m_convert;
      mw_late <= em_late;
      mw_result <= em_result;
      mw_addr <= em_addr;
      mw_size <= em_size;
      mw_unsigned <= em_unsigned;
      mw_load_tcm <= m_load_tcm && !m_convert;
      mw_write_tcm <= m_write_tcm && !em_amo && !m_convert;
      mw_amo <= em_amo && m_write_tcm && !m_convert;
      mw_amo_accepted <= 1'b0;
      mw_lr <= em_lr && !m_exc && !m_convert;
      mw_sc <= em_sc && !m_exc && !m_convert;
      mw_sc_ok <= m_sc_ok;
      mw_dev <= m_dev && !m_convert;
      mw_dev_write <= em_store;
      mw_got <= (em_got || m_rsp) && !m_convert;
      mw_data <= em_got ? em_data : dmem_rsp_rdata;
      mw_err <= em_got ? em_err : dmem_rsp_err;
      mw_csr <= em_csr && !m_convert;
      mw_csr_op <= em_csr_op;
      mw_csr_addr <= em_csr_addr;
      mw_csr_write <= em_csr_write && !m_convert;
      mw_input_read <= em_input_read && !m_convert;
      mw_mret <= em_mret && !m_convert;
      mw_dret <= em_dret && !m_convert;
      mw_wfi <= em_wfi && !m_convert;
      mw_serialize <= (em_fencei || em_csr_write) && !m_convert;
    end else begin
      if (lsu_w_accept && lsu_w_read) mw_amo_accepted <= 1'b1;
      if (rsp_to_w || dev_rsp_to_w) begin
        mw_got  <= 1'b1;
        mw_data <= w_rsp_data;
        mw_err  <= w_rsp_err;
      end
    end
  end

  // writeback
  assign w_wait_rsp = mw_valid && (mw_load_tcm || (mw_amo && mw_amo_accepted)) && !mw_got;
  assign rsp_to_w = lsu_rsp_live && w_wait_rsp;
  assign dev_rsp_to_w = mw_valid && mw_dev && dev_rsp_valid;

  wire w_have_rsp = mw_got || rsp_to_w || dev_rsp_to_w;

  assign w_rsp_data = mw_got ? mw_data : (mw_dev ? dev_rsp_rdata : dmem_rsp_rdata);
  assign w_rsp_err  = mw_got ? mw_err : (mw_dev ? dev_rsp_err : dmem_rsp_err);

  // the replay unit follows the retire port, so an input read waits two cycles after the
  // previous one
  localparam INPUT_READ_GAP = 2;

  reg [INPUT_READ_GAP-1:0] input_read_history_q;
  wire input_read_recent = |input_read_history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_read_history_q <= {INPUT_READ_GAP{1'b0}};
    end else if (ctl_flush) begin
      input_read_history_q <= {INPUT_READ_GAP{1'b0}};
    end else begin
      input_read_history_q <= {input_read_history_q[INPUT_READ_GAP-2:0], w_retire && mw_input_read};
    end
  end

  reg w_ready;
  always @(*) begin
    if (mw_exc) w_ready = 1'b1;
    else if (mw_load_tcm || mw_amo || mw_dev) w_ready = w_have_rsp;
    else if (mw_write_tcm) w_ready = lsu_w_accept;
    else if (mw_wfi) w_ready = irq_wake;
    else if (mw_input_read) w_ready = !input_read_recent && !ctl_input_hold;
    else w_ready = 1'b1;
  end

  // an input read held for the replay log has not sampled, so it counts as waiting outside
  assign w_input_held = mw_input_read && !mw_exc && ctl_input_hold;

  wire w_err_trap = (mw_load_tcm || mw_amo || mw_dev) && w_have_rsp && w_rsp_err;
  wire w_trap = mw_exc || w_err_trap;
  // a response that would trap during a freeze or halt waits in the capture register
  assign w_trap_blocked = w_err_trap && (ckpt_freeze || ctl_halt);

  assign w_done = mw_valid && w_ready && !w_trap_blocked;
  assign w_trap_now = w_done && w_trap;
  assign w_retire = w_done && !w_trap;
  assign flush_w = w_done && (w_trap || mw_mret || mw_dret || mw_serialize);
  assign w_lr_now = w_retire && mw_lr;
  assign w_sc_now = w_retire && mw_sc;
  assign w_mret = w_retire && mw_mret;
  assign w_dret = w_retire && mw_dret;

  assign w_trap_kind = mw_exc ? mw_exc_kind : CW_TRAP_EXCEPTION;
  assign w_trap_cause = mw_exc ? mw_exc_cause :
      ((mw_amo || (mw_dev && mw_dev_write)) ? CW_EXC_STORE_ACCESS : CW_EXC_LOAD_ACCESS);
  assign w_trap_tval = mw_exc ? mw_exc_tval : mw_addr;

  // csr read-modify-write
  wire input_replayed = mw_input_read && replay_read_valid;
  wire [CW_XLEN-1:0] csr_value = input_replayed ? replay_read_value : csr_rd_data;
  // a replayed cycle read loads mcycle with the recorded value, except with rd = x0, which
  // records zero
  wire w_cycle_replayed = input_replayed &&
      (mw_csr_addr == CW_CSR_MCYCLE || mw_csr_addr == CW_CSR_CYCLE);

  assign csr_cycle_load = w_cycle_replayed && w_rf_write;
  assign csr_wr_en = w_retire && mw_csr && mw_csr_write;

  always @(*) begin
    case (mw_csr_op)
      CW_CSR_OP_RS: csr_write_data = csr_value | mw_result;
      CW_CSR_OP_RC: csr_write_data = csr_value & ~mw_result;
      default: csr_write_data = mw_result;
    endcase
  end

  // result selection
  reg [CW_XLEN-1:0] w_value_sel;
  always @(*) begin
    if (mw_load_tcm || mw_amo || mw_dev) begin
      w_value_sel = load_extend(w_rsp_data, mw_addr[2:0], mw_size, mw_unsigned);
    end else if (mw_sc) begin
      w_value_sel = {{(CW_XLEN - 1) {1'b0}}, !mw_sc_ok};
    end else if (mw_csr) begin
      w_value_sel = csr_value;
    end else begin
      w_value_sel = mw_result;
    end
  end

  assign w_value = w_value_sel;
  assign w_rf_write = w_retire && mw_rd_we && (mw_rd != 5'd0);
  assign w_target = w_trap ? csr_trap_target :
      (mw_mret ? csr_mepc : (mw_dret ? csr_dpc : mw_next_pc));

  // retire port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_pc <= {CW_XLEN{1'b0}};
      ret_insn <= {CW_INSN_W{1'b0}};
      ret_step <= {CW_STEP_W{1'b0}};
      ret_rd <= {CW_REG_IDX_W{1'b0}};
      ret_rd_we <= 1'b0;
      ret_rd_data <= {CW_XLEN{1'b0}};
      ret_input_read <= 1'b0;
      ret_trap_kind <= CW_TRAP_NONE;
      ret_trap_cause <= {CW_CAUSE_W{1'b0}};
      ret_trap_tval <= {CW_XLEN{1'b0}};
    end else if (ctl_flush || !w_done) begin
      ret_valid <= 1'b0;
      ret_pc <= {CW_XLEN{1'b0}};
      ret_insn <= {CW_INSN_W{1'b0}};
      ret_step <= {CW_STEP_W{1'b0}};
      ret_rd <= {CW_REG_IDX_W{1'b0}};
      ret_rd_we <= 1'b0;
      ret_rd_data <= {CW_XLEN{1'b0}};
      ret_input_read <= 1'b0;
      ret_trap_kind <= CW_TRAP_NONE;
      ret_trap_cause <= {CW_CAUSE_W{1'b0}};
      ret_trap_tval <= {CW_XLEN{1'b0}};
    end else begin
      ret_valid <= 1'b1;
      ret_pc <= mw_pc;
      ret_insn <= (w_trap_now && w_trap_kind != CW_TRAP_EXCEPTION) ? {CW_INSN_W{1'b0}} : mw_insn;
      ret_step <= csr_step;
      ret_rd <= w_rf_write ? mw_rd : {CW_REG_IDX_W{1'b0}};
      ret_rd_we <= w_rf_write;
      ret_rd_data <= w_rf_write ? w_value : {CW_XLEN{1'b0}};
      ret_input_read <= w_retire && mw_input_read;
      ret_trap_kind <= w_trap_now ? w_trap_kind : CW_TRAP_NONE;
      ret_trap_cause <= w_trap_now ? w_trap_cause : {CW_CAUSE_W{1'b0}};
      ret_trap_tval <= w_trap_now ? w_trap_tval : {CW_XLEN{1'b0}};
    end
  end

endmodule
