module cw_core_mem (
    clk,
    rst_n,
    ctl_flush,
    e_move,
    m_move,
    m_convert,
    flush_w,
    de_pc,
    de_insn,
    de_exc,
    de_exc_kind,
    de_rd,
    de_rd_we,
    de_late,
    de_load,
    de_store,
    de_mem_size,
    de_mem_unsigned,
    de_amo_op,
    de_lr,
    de_sc,
    de_csr,
    de_csr_op,
    de_csr_addr,
    de_csr_write,
    de_input_read,
    de_mret,
    de_dret,
    de_wfi,
    de_fencei,
    ex_next_pc,
    ex_agen,
    ex_rs2,
    ex_tcm,
    ex_dev,
    e_exc,
    e_exc_cause,
    e_exc_tval,
    e_value,
    e_load_tcm,
    csr_priv,
    csr_debug_mode,
    csr_mstatus_mprv,
    csr_mstatus_mpp,
    csr_pmp_cfg,
    csr_pmp_addr,
    csr_pmp_mask,
    csr_resv_valid,
    csr_resv_addr,
    w_lr_now,
    w_sc_now,
    w_wait_rsp,
    mw_addr,
    dmem_req_valid,
    dmem_req_addr,
    dmem_req_size,
    dmem_req_write,
    dmem_req_amo,
    dmem_req_wdata,
    dmem_req_ready,
    dmem_rsp_valid,
    dmem_rsp_rdata,
    dmem_rsp_err,
    dev_req_valid,
    dev_req_addr,
    dev_req_size,
    dev_req_write,
    dev_req_wdata,
    dev_req_priv,
    dev_rsp_valid,
    em_valid,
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
    em_accepted,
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
    m_outside,
    m_sc_ok,
    m_rsp,
    lsu_free,
    lsu_m_accept,
    lsu_w_accept,
    lsu_w_pending,
    lsu_w_read,
    lsu_dev_free,
    lsu_dev_busy,
    lsu_rsp_live,
    lsu_busy
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_flush;

  // stage moves
  input wire e_move;
  input wire m_move;
  input wire m_convert;
  input wire flush_w;

  // instruction leaving execute
  input wire [CW_XLEN-1:0] de_pc;
  input wire [CW_INSN_W-1:0] de_insn;
  input wire de_exc;
  input wire [CW_TRAP_KIND_W-1:0] de_exc_kind;
  input wire [CW_REG_IDX_W-1:0] de_rd;
  input wire de_rd_we;
  input wire de_late;
  input wire de_load;
  input wire de_store;
  input wire [CW_SIZE_W-1:0] de_mem_size;
  input wire de_mem_unsigned;
  input wire [CW_AMO_OP_W-1:0] de_amo_op;
  input wire de_lr;
  input wire de_sc;
  input wire de_csr;
  input wire [CW_CSR_OP_W-1:0] de_csr_op;
  input wire [CW_CSR_ADDR_W-1:0] de_csr_addr;
  input wire de_csr_write;
  input wire de_input_read;
  input wire de_mret;
  input wire de_dret;
  input wire de_wfi;
  input wire de_fencei;
  input wire [CW_XLEN-1:0] ex_next_pc;
  input wire [CW_XLEN-1:0] ex_agen;
  input wire [CW_XLEN-1:0] ex_rs2;
  input wire ex_tcm;
  input wire ex_dev;
  input wire e_exc;
  input wire [CW_CAUSE_W-1:0] e_exc_cause;
  input wire [CW_XLEN-1:0] e_exc_tval;
  input wire [CW_XLEN-1:0] e_value;
  input wire e_load_tcm;

  // privilege, pmp and reservation
  input wire [CW_PRIV_W-1:0] csr_priv;
  input wire csr_debug_mode;
  input wire csr_mstatus_mprv;
  input wire [CW_PRIV_W-1:0] csr_mstatus_mpp;
  input wire [CW_PMP_CFG_ALL_W-1:0] csr_pmp_cfg;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_addr;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_mask;
  input wire csr_resv_valid;
  input wire [CW_XLEN-1:0] csr_resv_addr;
  input wire w_lr_now;
  input wire w_sc_now;
  input wire w_wait_rsp;
  input wire [CW_XLEN-1:0] mw_addr;

  // data access to itcm and dtcm
  output wire dmem_req_valid;
  output wire [CW_ADDR_W-1:0] dmem_req_addr;
  output wire [CW_SIZE_W-1:0] dmem_req_size;
  output wire dmem_req_write;
  output wire [CW_AMO_OP_W-1:0] dmem_req_amo;
  output wire [CW_XLEN-1:0] dmem_req_wdata;
  input wire dmem_req_ready;
  input wire dmem_rsp_valid;
  input wire [CW_XLEN-1:0] dmem_rsp_rdata;
  input wire dmem_rsp_err;

  // device access through the commit gate
  output wire dev_req_valid;
  output wire [CW_ADDR_W-1:0] dev_req_addr;
  output wire [CW_SIZE_W-1:0] dev_req_size;
  output wire dev_req_write;
  output wire [CW_XLEN-1:0] dev_req_wdata;
  output wire dev_req_priv;
  input wire dev_rsp_valid;

  // memory stage register
  output reg em_valid;
  output reg [CW_XLEN-1:0] em_pc;
  output reg [CW_XLEN-1:0] em_next_pc;
  output reg [CW_INSN_W-1:0] em_insn;
  output reg em_exc;
  output reg [CW_TRAP_KIND_W-1:0] em_exc_kind;
  output reg [CW_REG_IDX_W-1:0] em_rd;
  output reg em_rd_we;
  output reg em_late;
  output reg [CW_XLEN-1:0] em_result;
  output reg [CW_XLEN-1:0] em_addr;
  output reg em_store;
  output reg [CW_SIZE_W-1:0] em_size;
  output reg em_unsigned;
  output wire em_amo;
  output reg em_lr;
  output reg em_sc;
  output reg em_accepted;
  output reg em_got;
  output reg [CW_XLEN-1:0] em_data;
  output reg em_err;
  output reg em_csr;
  output reg [CW_CSR_OP_W-1:0] em_csr_op;
  output reg [CW_CSR_ADDR_W-1:0] em_csr_addr;
  output reg em_csr_write;
  output reg em_input_read;
  output reg em_mret;
  output reg em_dret;
  output reg em_wfi;
  output reg em_fencei;

  // memory stage decisions
  output wire m_exc;
  output wire [CW_CAUSE_W-1:0] m_exc_cause;
  output wire [CW_XLEN-1:0] m_exc_tval;
  output wire m_load_tcm;
  output wire m_write_tcm;
  output wire m_dev;
  output wire m_outside;
  output wire m_sc_ok;
  output wire m_rsp;

  // request port status
  output wire lsu_free;
  output wire lsu_m_accept;
  output wire lsu_w_accept;
  output wire lsu_w_pending;
  output wire lsu_w_read;
  output wire lsu_dev_free;
  output wire lsu_dev_busy;
  output wire lsu_rsp_live;
  output wire lsu_busy;

  reg [CW_CAUSE_W-1:0] em_exc_cause;
  reg [CW_XLEN-1:0] em_exc_tval;
  reg [CW_XLEN-1:0] em_wdata;
  reg [CW_AMO_OP_W-1:0] em_amo_op;
  reg em_load;
  reg em_tcm;
  reg em_dev;
  reg em_issued;

  wire m_load_issue;
  wire e_load_issue;

  // execute to memory
  task clear_memory_stage;
    begin
      em_valid <= 1'b0;
      em_pc <= {CW_XLEN{1'b0}};
      em_next_pc <= {CW_XLEN{1'b0}};
      em_insn <= {CW_INSN_W{1'b0}};
      em_exc <= 1'b0;
      em_exc_kind <= CW_TRAP_NONE;
      em_exc_cause <= {CW_CAUSE_W{1'b0}};
      em_exc_tval <= {CW_XLEN{1'b0}};
      em_rd <= {CW_REG_IDX_W{1'b0}};
      em_rd_we <= 1'b0;
      em_late <= 1'b0;
      em_result <= {CW_XLEN{1'b0}};
      em_addr <= {CW_XLEN{1'b0}};
      em_wdata <= {CW_XLEN{1'b0}};
      em_load <= 1'b0;
      em_store <= 1'b0;
      em_size <= {CW_SIZE_W{1'b0}};
      em_unsigned <= 1'b0;
      em_amo_op <= CW_AMO_NONE;
      em_lr <= 1'b0;
      em_sc <= 1'b0;
      em_tcm <= 1'b0;
      em_dev <= 1'b0;
      em_issued <= 1'b0;
      em_accepted <= 1'b0;
      em_got <= 1'b0;
      em_data <= {CW_XLEN{1'b0}};
      em_err <= 1'b0;
      em_csr <= 1'b0;
      em_csr_op <= {CW_CSR_OP_W{1'b0}};
      em_csr_addr <= {CW_CSR_ADDR_W{1'b0}};
      em_csr_write <= 1'b0;
      em_input_read <= 1'b0;
      em_mret <= 1'b0;
      em_dret <= 1'b0;
      em_wfi <= 1'b0;
      em_fencei <= 1'b0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_memory_stage;
    end else if (ctl_flush) begin
      clear_memory_stage;
    end else if (flush_w || ((m_move || m_convert) && !e_move)) begin
      em_valid <= 1'b0;
    end else if (e_move) begin
      em_valid <= 1'b1;
      em_pc <= de_pc;
      em_next_pc <= ex_next_pc;
      em_insn <= de_insn;
      em_exc <= e_exc;
      em_exc_kind <= e_exc ? (de_exc ? de_exc_kind : CW_TRAP_EXCEPTION) : CW_TRAP_NONE;
      em_exc_cause <= e_exc ? e_exc_cause : {CW_CAUSE_W{1'b0}};
      em_exc_tval <= e_exc ? e_exc_tval : {CW_XLEN{1'b0}};
      em_rd <= de_rd;
      em_rd_we <= de_rd_we && !e_exc;
      em_late <= de_late;
      em_result <= e_value;
      em_addr <= ex_agen;
      em_wdata <= ex_rs2;
      em_load <= de_load && !e_exc;
      em_store <= de_store && !e_exc;
      em_size <= de_mem_size;
      em_unsigned <= de_mem_unsigned;
      em_amo_op <= e_exc ? CW_AMO_NONE : de_amo_op;
      em_lr <= de_lr && !e_exc;
      em_sc <= de_sc && !e_exc;
      em_tcm <= ex_tcm;
      em_dev <= ex_dev;
      em_issued <= e_load_issue;
      em_accepted <= 1'b0;
      em_got <= 1'b0;
      em_data <= {CW_XLEN{1'b0}};
      em_err <= 1'b0;
      em_csr <= de_csr && !e_exc;
      em_csr_op <= de_csr_op;
      em_csr_addr <= de_csr_addr;
      em_csr_write <= de_csr_write && !e_exc;
      em_input_read <= de_input_read && !e_exc;
      em_mret <= de_mret && !e_exc;
      em_dret <= de_dret && !e_exc;
      em_wfi <= de_wfi && !e_exc;
      em_fencei <= de_fencei && !e_exc;
    end else begin
      if (m_load_issue) em_issued <= 1'b1;
      if (lsu_m_accept) em_accepted <= 1'b1;
      if (m_rsp) begin
        em_got  <= 1'b1;
        em_data <= dmem_rsp_rdata;
        em_err  <= dmem_rsp_err;
      end
    end
  end

  // pmp check of the data address
  wire priv_effective_m = (csr_mstatus_mprv && !csr_debug_mode) ? (csr_mstatus_mpp == CW_PRIV_M) :
      (csr_priv == CW_PRIV_M);
  wire [CW_PRIV_W-1:0] priv_effective = priv_effective_m ? CW_PRIV_M : CW_PRIV_U;
  wire em_memop = em_load || em_store || em_amo || em_lr || em_sc;
  wire pmp_read_fault;
  wire pmp_write_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  wire pmp_exec_fault;
  /* verilator lint_on UNUSEDSIGNAL */

  assign em_amo = (em_amo_op != CW_AMO_NONE);

  cw_core_pmp u_pmp_data (
      .pmp_cfg        (csr_pmp_cfg),
      .pmp_addr       (csr_pmp_addr),
      .pmp_mask       (csr_pmp_mask),
      .chk_addr       (em_addr),
      .chk_size       (em_size),
      .chk_priv       (priv_effective),
      .chk_read_fault (pmp_read_fault),
      .chk_write_fault(pmp_write_fault),
      .chk_exec_fault (pmp_exec_fault)
  );

  wire pmp_fault = ((em_load || em_lr || em_amo) && pmp_read_fault) ||
      ((em_store || em_sc || em_amo) && pmp_write_fault);

  wire m_pmp_fault = em_memop && !em_exc && pmp_fault;

  assign m_exc = em_exc || m_pmp_fault;
  assign m_exc_cause = em_exc ? em_exc_cause :
      ((em_load || em_lr) ? CW_EXC_LOAD_ACCESS : CW_EXC_STORE_ACCESS);
  assign m_exc_tval = em_exc ? em_exc_tval : em_addr;

  // reservation as it will be after the writeback instruction
  wire resv_valid_next = w_lr_now || (csr_resv_valid && !w_sc_now);
  wire [CW_XLEN-1:0] resv_addr_next = w_lr_now ? mw_addr : csr_resv_addr;

  assign m_sc_ok = resv_valid_next && (resv_addr_next == em_addr);

  // access classes
  assign m_load_tcm = (em_load || em_lr) && em_tcm && !m_exc;
  assign m_write_tcm = (em_store || em_amo || (em_sc && m_sc_ok)) && em_tcm && !m_exc;
  assign m_dev = em_dev && (em_load || em_store) && !m_exc;
  assign m_outside = m_dev || em_wfi || ((em_store || em_amo || em_sc) && em_tcm);

  // request issue
  wire m_store_issue = m_move && m_write_tcm;
  wire m_drop = m_convert || (m_move && m_exc);
  wire kill_rsp = flush_w || m_drop;

  assign m_load_issue = em_valid && m_load_tcm && !em_issued && lsu_free && !flush_w && !m_convert;
  assign e_load_issue = e_move && e_load_tcm && lsu_free && !m_store_issue;
  assign m_rsp = lsu_rsp_live && !w_wait_rsp;

  cw_core_lsu u_lsu (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_flush       (ctl_flush),
      .lsu_store_issue (m_store_issue),
      .lsu_load_issue_m(m_load_issue),
      .lsu_load_issue_e(e_load_issue),
      .lsu_kill        (kill_rsp),
      .lsu_dev_issue   (m_move && m_dev),
      .em_addr         (em_addr[CW_ADDR_W-1:0]),
      .em_size         (em_size),
      .em_amo_op       (em_amo_op),
      .em_store        (em_store),
      .em_wdata        (em_wdata),
      .ex_agen         (ex_agen[CW_ADDR_W-1:0]),
      .de_mem_size     (de_mem_size),
      .dev_priv_m      (priv_effective_m),
      .dmem_req_valid  (dmem_req_valid),
      .dmem_req_addr   (dmem_req_addr),
      .dmem_req_size   (dmem_req_size),
      .dmem_req_write  (dmem_req_write),
      .dmem_req_amo    (dmem_req_amo),
      .dmem_req_wdata  (dmem_req_wdata),
      .dmem_req_ready  (dmem_req_ready),
      .dmem_rsp_valid  (dmem_rsp_valid),
      .dev_req_valid   (dev_req_valid),
      .dev_req_addr    (dev_req_addr),
      .dev_req_size    (dev_req_size),
      .dev_req_write   (dev_req_write),
      .dev_req_wdata   (dev_req_wdata),
      .dev_req_priv    (dev_req_priv),
      .dev_rsp_valid   (dev_rsp_valid),
      .lsu_free        (lsu_free),
      .lsu_m_accept    (lsu_m_accept),
      .lsu_w_accept    (lsu_w_accept),
      .lsu_w_pending   (lsu_w_pending),
      .lsu_w_read      (lsu_w_read),
      .lsu_dev_free    (lsu_dev_free),
      .lsu_dev_busy    (lsu_dev_busy),
      .lsu_rsp_live    (lsu_rsp_live),
      .lsu_busy        (lsu_busy)
  );

endmodule
