module cw_core (
    clk,
    rst_n,
    cfg_boot_addr,
    cfg_debug_addr,
    cfg_hart_id,
    cfg_split,
    ctl_halt,
    ctl_flush,
    ctl_input_hold,
    ctl_freeze,
    imem_req_valid,
    imem_req_addr,
    imem_req_ready,
    imem_rsp_valid,
    imem_rsp_data,
    imem_rsp_err,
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
    dev_rsp_rdata,
    dev_rsp_err,
    irq_ext,
    irq_timer,
    irq_soft,
    debug_req,
    mtime,
    replay_active,
    replay_event_valid,
    replay_event_step,
    replay_event_kind,
    replay_event_cause,
    replay_read_valid,
    replay_read_value,
    ckpt_req,
    ckpt_hold,
    ckpt_tap_valid,
    ckpt_tap_data,
    ctl_tap,
    restore_valid,
    restore_index,
    restore_data,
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
    ret_trap_tval,
    sig_value,
    stat_priv,
    stat_debug_mode,
    stat_wfi,
    stat_idle
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  input wire clk;
  input wire rst_n;

  // configuration, static while the core runs
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire [CW_ADDR_W-1:0] cfg_debug_addr;
  // the harts are numbered 0 and 1, so the units take bit 0 alone
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_XLEN-1:0] cfg_hart_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_split;

  // hold: boot hold, rollback and safe state
  input wire ctl_halt;
  input wire ctl_flush;

  // replay log full, input reads wait and no live trap is taken
  input wire ctl_input_hold;

  // freeze: every flop holds from the end of this cycle, inputs are not consumed
  input wire ctl_freeze;

  // instruction fetch, itcm only
  output wire imem_req_valid;
  output wire [CW_ADDR_W-1:0] imem_req_addr;
  input wire imem_req_ready;
  input wire imem_rsp_valid;
  input wire [CW_XLEN-1:0] imem_rsp_data;
  input wire imem_rsp_err;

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
  input wire [CW_XLEN-1:0] dev_rsp_rdata;
  input wire dev_rsp_err;

  // interrupts, debug request and time
  input wire irq_ext;
  input wire irq_timer;
  input wire irq_soft;
  input wire debug_req;
  input wire [CW_XLEN-1:0] mtime;

  // replay
  input wire replay_active;
  input wire replay_event_valid;
  input wire [CW_STEP_W-1:0] replay_event_step;
  input wire [CW_REPLAY_KIND_W-1:0] replay_event_kind;
  input wire [CW_CAUSE_W-1:0] replay_event_cause;
  input wire replay_read_valid;
  input wire [CW_XLEN-1:0] replay_read_value;

  // checkpoint freeze and state tap
  input wire ckpt_req;
  output wire ckpt_hold;
  output wire ckpt_tap_valid;
  output wire [CW_TAP_W-1:0] ckpt_tap_data;

  // retired state on the tap in this cycle, frozen or not
  input wire ctl_tap;

  // restore
  input wire restore_valid;
  input wire [CW_ARCH_IDX_W-1:0] restore_index;
  input wire [CW_XLEN-1:0] restore_data;

  // retire port
  output wire ret_valid;
  output wire [CW_XLEN-1:0] ret_pc;
  output wire [CW_INSN_W-1:0] ret_insn;
  output wire [CW_STEP_W-1:0] ret_step;
  output wire [CW_REG_IDX_W-1:0] ret_rd;
  output wire ret_rd_we;
  output wire [CW_XLEN-1:0] ret_rd_data;
  output wire ret_input_read;
  output wire [CW_TRAP_KIND_W-1:0] ret_trap_kind;
  output wire [CW_CAUSE_W-1:0] ret_trap_cause;
  output wire [CW_XLEN-1:0] ret_trap_tval;

  // state signature and status
  output wire [CW_XLEN-1:0] sig_value;
  output wire [CW_PRIV_W-1:0] stat_priv;
  output wire stat_debug_mode;
  output wire stat_wfi;
  output wire stat_idle;

  localparam CSR_WORDS = CW_ARCH_WORDS - CW_ARCH_MODE;

  // clock of every flop in the core
  wire core_clk;

  cw_clk_gate u_clk_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .gate_enable(!ctl_freeze),
      .gate_clk   (core_clk)
  );

  // csr unit outputs
  wire [CW_XLEN-1:0] csr_pc;
  wire [CW_PRIV_W-1:0] csr_priv;
  wire csr_debug_mode;
  wire csr_mstatus_mie;
  wire csr_mstatus_mprv;
  wire [CW_PRIV_W-1:0] csr_mstatus_mpp;
  wire csr_mstatus_tw;
  wire [CW_XLEN-1:0] csr_mie;
  wire [CW_COUNTER_W-1:0] csr_mcounteren;
  wire csr_ebreakm;
  wire csr_ebreaku;
  wire [CW_PMP_CFG_ALL_W-1:0] csr_pmp_cfg;
  wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_addr;
  wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_mask;
  wire csr_resv_valid;
  wire [CW_XLEN-1:0] csr_resv_addr;
  wire [CW_STEP_W-1:0] csr_step;
  wire [CW_STEP_W-1:0] csr_step_plus_one;
  wire [CW_XLEN-1:0] csr_trap_target;
  wire [CW_XLEN-1:0] csr_mepc;
  wire [CW_XLEN-1:0] csr_dpc;
  wire [CSR_WORDS*CW_XLEN-1:0] csr_arch_words;
  wire [CW_XLEN-1:0] csr_rd_data;
  wire csr_booted;

  // pipeline control
  wire ckpt_freeze;
  wire ckpt_boundary;
  wire fetch_enable;
  wire fetch_redirect;
  wire [CW_XLEN-1:0] fetch_redirect_pc;
  wire redirect_q;
  wire d_move;
  wire d_predict;
  wire e_live;
  wire e_late_wait;
  wire e_move;
  wire m_move;
  wire m_convert;
  wire [CW_TRAP_KIND_W-1:0] take_kind;
  wire [CW_CAUSE_W-1:0] take_cause;
  wire irq_wake;

  // memory stage
  wire em_valid;
  wire [CW_XLEN-1:0] em_pc;
  wire [CW_XLEN-1:0] em_next_pc;
  wire [CW_INSN_W-1:0] em_insn;
  wire em_exc;
  wire [CW_TRAP_KIND_W-1:0] em_exc_kind;
  wire [CW_REG_IDX_W-1:0] em_rd;
  wire em_rd_we;
  wire em_late;
  wire [CW_XLEN-1:0] em_result;
  wire [CW_XLEN-1:0] em_addr;
  wire em_store;
  wire [CW_SIZE_W-1:0] em_size;
  wire em_unsigned;
  wire em_amo;
  wire em_lr;
  wire em_sc;
  wire em_accepted;
  wire em_got;
  wire [CW_XLEN-1:0] em_data;
  wire em_err;
  wire em_csr;
  wire [CW_CSR_OP_W-1:0] em_csr_op;
  wire [CW_CSR_ADDR_W-1:0] em_csr_addr;
  wire em_csr_write;
  wire em_input_read;
  wire em_mret;
  wire em_dret;
  wire em_wfi;
  wire em_fencei;
  wire m_exc;
  wire [CW_CAUSE_W-1:0] m_exc_cause;
  wire [CW_XLEN-1:0] m_exc_tval;
  wire m_load_tcm;
  wire m_write_tcm;
  wire m_dev;
  wire m_outside;
  wire m_sc_ok;
  wire m_rsp;
  wire lsu_free;
  wire lsu_m_accept;
  wire lsu_w_accept;
  wire lsu_w_pending;
  wire lsu_w_read;
  wire lsu_dev_free;
  wire lsu_dev_busy;
  wire lsu_rsp_live;
  wire lsu_busy;

  // writeback stage
  wire mw_valid;
  wire [CW_XLEN-1:0] mw_pc;
  wire [CW_REG_IDX_W-1:0] mw_rd;
  wire mw_rd_we;
  wire mw_late;
  wire [CW_XLEN-1:0] mw_addr;
  wire mw_dev;
  wire mw_wfi;
  wire [CW_CSR_ADDR_W-1:0] mw_csr_addr;
  wire w_wait_rsp;
  wire w_done;
  wire w_retire;
  wire [CW_XLEN-1:0] w_target;
  wire w_trap_now;
  wire [CW_TRAP_KIND_W-1:0] w_trap_kind;
  wire [CW_CAUSE_W-1:0] w_trap_cause;
  wire [CW_XLEN-1:0] w_trap_tval;
  wire w_trap_blocked;
  wire w_input_held;
  wire w_lr_now;
  wire w_sc_now;
  wire w_mret;
  wire w_dret;
  wire flush_w;
  wire csr_wr_en;
  wire [CW_XLEN-1:0] csr_write_data;
  wire csr_cycle_load;

  // decode to execute register
  reg de_predicted;
  reg de_valid;
  reg [CW_XLEN-1:0] de_pc;
  reg [CW_XLEN-1:0] de_pc_next;
  reg [CW_INSN_W-1:0] de_insn;
  reg de_exc;
  reg [CW_TRAP_KIND_W-1:0] de_exc_kind;
  reg [CW_CAUSE_W-1:0] de_exc_cause;
  reg [CW_XLEN-1:0] de_exc_tval;
  reg [CW_REG_IDX_W-1:0] de_rd;
  reg de_rd_we;
  reg [CW_REG_IDX_W-1:0] de_rs1;
  reg [CW_REG_IDX_W-1:0] de_rs2;
  reg de_rs1_use;
  reg de_rs2_use;
  reg [CW_XLEN-1:0] de_rs1_val;
  reg [CW_XLEN-1:0] de_rs2_val;
  reg [CW_XLEN-1:0] de_imm;
  reg [CW_ALU_OP_W-1:0] de_alu_op;
  reg de_alu_word;
  reg de_opa_pc;
  reg de_opa_zero;
  reg de_opb_imm;
  reg de_branch;
  reg [CW_FUNCT3_W-1:0] de_funct3;
  reg de_jal;
  reg de_jalr;
  reg de_load;
  reg de_store;
  reg [CW_SIZE_W-1:0] de_mem_size;
  reg de_mem_unsigned;
  reg [CW_AMO_OP_W-1:0] de_amo_op;
  reg de_lr;
  reg de_sc;
  reg de_mul;
  reg de_div;
  reg [CW_MD_OP_W-1:0] de_md_op;
  reg de_md_word;
  reg de_csr;
  reg [CW_CSR_OP_W-1:0] de_csr_op;
  reg de_csr_imm;
  reg [CW_CSR_ADDR_W-1:0] de_csr_addr;
  reg de_csr_write;
  reg de_input_read;
  reg de_mret;
  reg de_dret;
  reg de_wfi;
  reg de_fencei;
  reg e_md_started_q;
  reg e_md_have_q;
  reg [CW_XLEN-1:0] e_md_result_q;

  // fetch
  wire fd_valid;
  wire [CW_XLEN-1:0] fd_pc;
  wire [CW_INSN_W-1:0] fd_insn;
  wire fd_compressed;
  wire fd_fault;
  wire fd_fault_upper;
  wire fetch_busy;

  cw_core_fetch u_fetch (
      .clk              (core_clk),
      .rst_n            (rst_n),
      .fetch_flush      (ctl_flush),
      .fetch_enable     (fetch_enable),
      .fetch_redirect   (fetch_redirect),
      .fetch_redirect_pc(fetch_redirect_pc),
      .fetch_priv       (csr_priv),
      .fetch_pmp_cfg    (csr_pmp_cfg),
      .fetch_pmp_addr   (csr_pmp_addr),
      .fetch_pmp_mask   (csr_pmp_mask),
      .imem_req_valid   (imem_req_valid),
      .imem_req_addr    (imem_req_addr),
      .imem_req_ready   (imem_req_ready),
      .imem_rsp_valid   (imem_rsp_valid),
      .imem_rsp_data    (imem_rsp_data),
      .imem_rsp_err     (imem_rsp_err),
      .fd_ready         (d_move),
      .fd_valid         (fd_valid),
      .fd_pc            (fd_pc),
      .fd_insn          (fd_insn),
      .fd_compressed    (fd_compressed),
      .fd_fault         (fd_fault),
      .fd_fault_upper   (fd_fault_upper),
      .fetch_busy       (fetch_busy)
  );

  // decode
  wire [CW_REG_IDX_W-1:0] dec_rd;
  wire dec_rd_we;
  wire [CW_REG_IDX_W-1:0] dec_rs1;
  wire [CW_REG_IDX_W-1:0] dec_rs2;
  wire dec_rs1_use;
  wire dec_rs2_use;
  wire [CW_FUNCT3_W-1:0] dec_funct3;
  wire [CW_XLEN-1:0] dec_imm;
  wire [CW_ALU_OP_W-1:0] dec_alu_op;
  wire dec_alu_word;
  wire dec_opa_pc;
  wire dec_opa_zero;
  wire dec_opb_imm;
  wire dec_branch;
  wire dec_jal;
  wire dec_jalr;
  wire dec_load;
  wire dec_store;
  wire [CW_SIZE_W-1:0] dec_mem_size;
  wire dec_mem_unsigned;
  wire [CW_AMO_OP_W-1:0] dec_amo_op;
  wire dec_lr;
  wire dec_sc;
  wire dec_mul;
  wire dec_div;
  wire [CW_MD_OP_W-1:0] dec_md_op;
  wire dec_md_word;
  wire dec_csr;
  wire [CW_CSR_OP_W-1:0] dec_csr_op;
  wire dec_csr_imm;
  wire [CW_CSR_ADDR_W-1:0] dec_csr_addr;
  wire dec_csr_write;
  wire dec_input_read;
  wire dec_mret;
  wire dec_dret;
  wire dec_wfi;
  wire dec_fencei;
  wire dec_exc;
  wire [CW_TRAP_KIND_W-1:0] dec_exc_kind;
  wire [CW_CAUSE_W-1:0] dec_exc_cause;
  wire dec_exc_tval_insn;

  cw_core_decode u_decode (
      .dec_insn_raw     (fd_insn),
      .dec_compressed   (fd_compressed),
      .dec_priv         (csr_priv),
      .dec_debug_mode   (csr_debug_mode),
      .dec_mstatus_tw   (csr_mstatus_tw),
      .dec_mcounteren   (csr_mcounteren),
      .dec_ebreakm      (csr_ebreakm),
      .dec_ebreaku      (csr_ebreaku),
      .dec_rd           (dec_rd),
      .dec_rd_we        (dec_rd_we),
      .dec_rs1          (dec_rs1),
      .dec_rs2          (dec_rs2),
      .dec_rs1_use      (dec_rs1_use),
      .dec_rs2_use      (dec_rs2_use),
      .dec_funct3       (dec_funct3),
      .dec_imm          (dec_imm),
      .dec_alu_op       (dec_alu_op),
      .dec_alu_word     (dec_alu_word),
      .dec_opa_pc       (dec_opa_pc),
      .dec_opa_zero     (dec_opa_zero),
      .dec_opb_imm      (dec_opb_imm),
      .dec_branch       (dec_branch),
      .dec_jal          (dec_jal),
      .dec_jalr         (dec_jalr),
      .dec_load         (dec_load),
      .dec_store        (dec_store),
      .dec_mem_size     (dec_mem_size),
      .dec_mem_unsigned (dec_mem_unsigned),
      .dec_amo_op       (dec_amo_op),
      .dec_lr           (dec_lr),
      .dec_sc           (dec_sc),
      .dec_mul          (dec_mul),
      .dec_div          (dec_div),
      .dec_md_op        (dec_md_op),
      .dec_md_word      (dec_md_word),
      .dec_csr          (dec_csr),
      .dec_csr_op       (dec_csr_op),
      .dec_csr_imm      (dec_csr_imm),
      .dec_csr_addr     (dec_csr_addr),
      .dec_csr_write    (dec_csr_write),
      .dec_input_read   (dec_input_read),
      .dec_mret         (dec_mret),
      .dec_dret         (dec_dret),
      .dec_wfi          (dec_wfi),
      .dec_fencei       (dec_fencei),
      .dec_exc          (dec_exc),
      .dec_exc_kind     (dec_exc_kind),
      .dec_exc_cause    (dec_exc_cause),
      .dec_exc_tval_insn(dec_exc_tval_insn)
  );

  // register read with write-through from writeback
  wire [CW_XLEN-1:0] rf_rs1_data;
  wire [CW_XLEN-1:0] rf_rs2_data;
  wire [(CW_REGS-1)*CW_XLEN-1:0] rf_flat;
  wire w_rf_write;
  wire [CW_XLEN-1:0] w_value;

  wire [CW_XLEN-1:0] d_rs1_val = (w_rf_write && mw_rd == dec_rs1) ? w_value : rf_rs1_data;
  wire [CW_XLEN-1:0] d_rs2_val = (w_rf_write && mw_rd == dec_rs2) ? w_value : rf_rs2_data;

  // fetch faults first, then decode exceptions
  wire [CW_XLEN-1:0] d_pc_next = fd_pc + (fd_compressed ? 64'd2 : 64'd4);
  wire d_exc = fd_fault || dec_exc;
  wire [CW_TRAP_KIND_W-1:0] d_exc_kind = fd_fault ? CW_TRAP_EXCEPTION : dec_exc_kind;
  wire [CW_CAUSE_W-1:0] d_exc_cause = fd_fault ? CW_EXC_INSN_ACCESS : dec_exc_cause;
  reg [CW_XLEN-1:0] d_exc_tval;

  always @(*) begin
    if (fd_fault) begin
      d_exc_tval = fd_fault_upper ? fd_pc + 64'd2 : fd_pc;
    end else if (dec_exc_tval_insn) begin
      d_exc_tval = {{(CW_XLEN - CW_INSN_W) {1'b0}}, fd_insn};
    end else if (dec_exc_kind == CW_TRAP_EXCEPTION && dec_exc_cause == CW_EXC_BREAKPOINT) begin
      d_exc_tval = fd_pc;
    end else begin
      d_exc_tval = {CW_XLEN{1'b0}};
    end
  end

  // static prediction: jal and backward branches are taken, the redirect is registered
  wire d_predict_taken = !d_exc && (dec_jal || (dec_branch && dec_imm[CW_XLEN-1]));
  wire [CW_XLEN-1:0] d_predict_pc = fd_pc + dec_imm;
  wire de_late = de_load || de_lr || de_sc || de_csr || (de_amo_op != CW_AMO_NONE);

  // execute
  wire [CW_XLEN-1:0] ex_rs1;
  wire [CW_XLEN-1:0] ex_rs2;
  wire [CW_XLEN-1:0] ex_alu_result;
  wire [CW_XLEN-1:0] ex_agen;
  wire ex_taken;
  wire [CW_XLEN-1:0] ex_target;
  wire [CW_XLEN-1:0] ex_next_pc;
  wire ex_tcm;
  wire ex_dev;
  wire ex_misaligned;
  wire ex_access_fault;
  wire de_amo = (de_amo_op != CW_AMO_NONE);

  // A late result that is not written this cycle holds its consumer in execute (e_late_wait), so
  // the writeback bypass does not wait for w_rf_write, which follows the data TCM's ready.
  wire mw_fwd_valid = mw_valid && mw_rd_we;

  cw_core_exec u_exec (
      .clk            (core_clk),
      .rst_n          (rst_n),
      .cfg_split      (cfg_split),
      .cfg_half       (cfg_hart_id[0]),
      .de_pc          (de_pc),
      .de_pc_next     (de_pc_next),
      .de_rs1         (de_rs1),
      .de_rs2         (de_rs2),
      .de_rs1_val     (de_rs1_val),
      .de_rs2_val     (de_rs2_val),
      .de_imm         (de_imm),
      .de_alu_op      (de_alu_op),
      .de_alu_word    (de_alu_word),
      .de_opa_pc      (de_opa_pc),
      .de_opa_zero    (de_opa_zero),
      .de_opb_imm     (de_opb_imm),
      .de_branch      (de_branch),
      .de_funct3      (de_funct3),
      .de_jal         (de_jal),
      .de_jalr        (de_jalr),
      .de_load        (de_load),
      .de_store       (de_store),
      .de_mem_size    (de_mem_size),
      .de_amo         (de_amo),
      .de_lr          (de_lr),
      .de_sc          (de_sc),
      .em_fwd_valid   (em_valid && em_rd_we && !em_late),
      .em_fwd_rd      (em_rd),
      .em_fwd_value   (em_result),
      .mw_fwd_valid   (mw_fwd_valid),
      .mw_fwd_rd      (mw_rd),
      .mw_fwd_value   (w_value),
      .ex_rs1         (ex_rs1),
      .ex_rs2         (ex_rs2),
      .ex_alu_result  (ex_alu_result),
      .ex_agen        (ex_agen),
      .ex_taken       (ex_taken),
      .ex_target      (ex_target),
      .ex_next_pc     (ex_next_pc),
      .ex_tcm         (ex_tcm),
      .ex_dev         (ex_dev),
      .ex_misaligned  (ex_misaligned),
      .ex_access_fault(ex_access_fault)
  );

  // exceptions found in execute
  wire e_mem_store_class = de_store || de_amo || de_sc;
  wire e_exc = de_exc || ex_misaligned || ex_access_fault;
  reg [CW_CAUSE_W-1:0] e_exc_cause;

  always @(*) begin
    if (de_exc) begin
      e_exc_cause = de_exc_cause;
    end else if (ex_misaligned) begin
      e_exc_cause = e_mem_store_class ? CW_EXC_STORE_MISALIGNED : CW_EXC_LOAD_MISALIGNED;
    end else begin
      e_exc_cause = e_mem_store_class ? CW_EXC_STORE_ACCESS : CW_EXC_LOAD_ACCESS;
    end
  end

  wire [CW_XLEN-1:0] e_exc_tval = de_exc ? de_exc_tval : ex_agen;

  // multiply and divide hold the instruction in execute
  wire mul_done;
  wire [CW_XLEN-1:0] mul_result;
  wire div_busy;
  wire div_done;
  wire [CW_XLEN-1:0] div_result;
  wire md_kill = ctl_flush || flush_w || m_convert;
  wire mul_start = e_live && de_mul && !e_md_started_q && !md_kill && !e_late_wait;
  wire div_start = e_live && de_div && !e_md_started_q && !div_busy && !md_kill && !e_late_wait;
  wire md_done_now = e_md_started_q && (mul_done || div_done);
  wire e_md_ready = !(de_mul || de_div) || e_md_have_q || md_done_now;
  wire [CW_XLEN-1:0] md_value = e_md_have_q ? e_md_result_q : (mul_result | div_result);

  cw_core_mul u_mul (
      .clk       (core_clk),
      .rst_n     (rst_n),
      .mul_flush (md_kill),
      .mul_start (mul_start),
      .mul_op    (de_md_op),
      .mul_word  (de_md_word),
      .mul_a     (ex_rs1),
      .mul_b     (ex_rs2),
      .mul_done  (mul_done),
      .mul_result(mul_result)
  );

  cw_core_div u_div (
      .clk       (core_clk),
      .rst_n     (rst_n),
      .div_flush (md_kill),
      .div_start (div_start),
      .div_op    (de_md_op),
      .div_word  (de_md_word),
      .div_a     (ex_rs1),
      .div_b     (ex_rs2),
      .div_busy  (div_busy),
      .div_done  (div_done),
      .div_result(div_result)
  );

  wire [CW_XLEN-1:0] e_result = (de_jal || de_jalr) ? de_pc_next :
      ((de_mul || de_div) ? md_value : ex_alu_result);
  wire e_load_tcm = (de_load || de_lr) && ex_tcm && !e_exc;
  wire e_mispredict = (ex_taken != de_predicted);
  wire [CW_XLEN-1:0] e_correct_pc = ex_taken ? ex_target : de_pc_next;
  wire [CW_XLEN-1:0] e_value = de_csr ?
      (de_csr_imm ? {{(CW_XLEN - CW_REG_IDX_W) {1'b0}}, de_rs1} : ex_rs1) : e_result;

  // pipeline control and hazards
  cw_core_ctrl u_ctrl (
      .clk               (core_clk),
      .rst_n             (rst_n),
      .ctl_halt          (ctl_halt),
      .ctl_flush         (ctl_flush),
      .ctl_input_hold    (ctl_input_hold),
      .ckpt_req          (ckpt_req),
      .ckpt_freeze       (ckpt_freeze),
      .irq_ext           (irq_ext),
      .irq_timer         (irq_timer),
      .irq_soft          (irq_soft),
      .debug_req         (debug_req),
      .replay_active     (replay_active),
      .replay_event_valid(replay_event_valid),
      .replay_event_step (replay_event_step),
      .replay_event_kind (replay_event_kind),
      .replay_event_cause(replay_event_cause),
      .csr_pc            (csr_pc),
      .csr_priv          (csr_priv),
      .csr_debug_mode    (csr_debug_mode),
      .csr_mstatus_mie   (csr_mstatus_mie),
      .csr_mie           (csr_mie),
      .csr_step          (csr_step),
      .csr_step_plus_one (csr_step_plus_one),
      .csr_booted        (csr_booted),
      .fetch_busy        (fetch_busy),
      .fd_valid          (fd_valid),
      .fd_fault          (fd_fault),
      .dec_rs1           (dec_rs1),
      .dec_rs2           (dec_rs2),
      .dec_rs1_use       (dec_rs1_use),
      .dec_rs2_use       (dec_rs2_use),
      .d_predict_taken   (d_predict_taken),
      .d_predict_pc      (d_predict_pc),
      .de_valid          (de_valid),
      .de_rd             (de_rd),
      .de_rd_we          (de_rd_we),
      .de_late           (de_late),
      .de_rs1            (de_rs1),
      .de_rs2            (de_rs2),
      .de_rs1_use        (de_rs1_use),
      .de_rs2_use        (de_rs2_use),
      .e_md_ready        (e_md_ready),
      .e_mispredict      (e_mispredict),
      .e_correct_pc      (e_correct_pc),
      .em_valid          (em_valid),
      .em_rd             (em_rd),
      .em_rd_we          (em_rd_we),
      .em_late           (em_late),
      .em_accepted       (em_accepted),
      .m_exc             (m_exc),
      .m_load_tcm        (m_load_tcm),
      .m_write_tcm       (m_write_tcm),
      .m_dev             (m_dev),
      .m_outside         (m_outside),
      .lsu_free          (lsu_free),
      .lsu_m_accept      (lsu_m_accept),
      .lsu_w_pending     (lsu_w_pending),
      .lsu_dev_free      (lsu_dev_free),
      .lsu_dev_busy      (lsu_dev_busy),
      .lsu_busy          (lsu_busy),
      .dmem_req_ready    (dmem_req_ready),
      .mw_valid          (mw_valid),
      .mw_rd             (mw_rd),
      .mw_rd_we          (mw_rd_we),
      .mw_late           (mw_late),
      .mw_wfi            (mw_wfi),
      .mw_dev            (mw_dev),
      .w_done            (w_done),
      .w_rf_write        (w_rf_write),
      .w_trap_blocked    (w_trap_blocked),
      .w_input_held      (w_input_held),
      .flush_w           (flush_w),
      .w_target          (w_target),
      .fetch_enable      (fetch_enable),
      .fetch_redirect    (fetch_redirect),
      .fetch_redirect_pc (fetch_redirect_pc),
      .redirect_q        (redirect_q),
      .d_move            (d_move),
      .d_predict         (d_predict),
      .e_live            (e_live),
      .e_late_wait       (e_late_wait),
      .e_move            (e_move),
      .m_move            (m_move),
      .m_convert         (m_convert),
      .take_kind         (take_kind),
      .take_cause        (take_cause),
      .irq_wake          (irq_wake),
      .ckpt_boundary     (ckpt_boundary),
      .stat_idle         (stat_idle)
  );

  // memory
  cw_core_mem u_mem (
      .clk             (core_clk),
      .rst_n           (rst_n),
      .ctl_flush       (ctl_flush),
      .e_move          (e_move),
      .m_move          (m_move),
      .m_convert       (m_convert),
      .flush_w         (flush_w),
      .de_pc           (de_pc),
      .de_insn         (de_insn),
      .de_exc          (de_exc),
      .de_exc_kind     (de_exc_kind),
      .de_rd           (de_rd),
      .de_rd_we        (de_rd_we),
      .de_late         (de_late),
      .de_load         (de_load),
      .de_store        (de_store),
      .de_mem_size     (de_mem_size),
      .de_mem_unsigned (de_mem_unsigned),
      .de_amo_op       (de_amo_op),
      .de_lr           (de_lr),
      .de_sc           (de_sc),
      .de_csr          (de_csr),
      .de_csr_op       (de_csr_op),
      .de_csr_addr     (de_csr_addr),
      .de_csr_write    (de_csr_write),
      .de_input_read   (de_input_read),
      .de_mret         (de_mret),
      .de_dret         (de_dret),
      .de_wfi          (de_wfi),
      .de_fencei       (de_fencei),
      .ex_next_pc      (ex_next_pc),
      .ex_agen         (ex_agen),
      .ex_rs2          (ex_rs2),
      .ex_tcm          (ex_tcm),
      .ex_dev          (ex_dev),
      .e_exc           (e_exc),
      .e_exc_cause     (e_exc_cause),
      .e_exc_tval      (e_exc_tval),
      .e_value         (e_value),
      .e_load_tcm      (e_load_tcm),
      .csr_priv        (csr_priv),
      .csr_debug_mode  (csr_debug_mode),
      .csr_mstatus_mprv(csr_mstatus_mprv),
      .csr_mstatus_mpp (csr_mstatus_mpp),
      .csr_pmp_cfg     (csr_pmp_cfg),
      .csr_pmp_addr    (csr_pmp_addr),
      .csr_pmp_mask    (csr_pmp_mask),
      .csr_resv_valid  (csr_resv_valid),
      .csr_resv_addr   (csr_resv_addr),
      .w_lr_now        (w_lr_now),
      .w_sc_now        (w_sc_now),
      .w_wait_rsp      (w_wait_rsp),
      .mw_addr         (mw_addr),
      .dmem_req_valid  (dmem_req_valid),
      .dmem_req_addr   (dmem_req_addr),
      .dmem_req_size   (dmem_req_size),
      .dmem_req_write  (dmem_req_write),
      .dmem_req_amo    (dmem_req_amo),
      .dmem_req_wdata  (dmem_req_wdata),
      .dmem_req_ready  (dmem_req_ready),
      .dmem_rsp_valid  (dmem_rsp_valid),
      .dmem_rsp_rdata  (dmem_rsp_rdata),
      .dmem_rsp_err    (dmem_rsp_err),
      .dev_req_valid   (dev_req_valid),
      .dev_req_addr    (dev_req_addr),
      .dev_req_size    (dev_req_size),
      .dev_req_write   (dev_req_write),
      .dev_req_wdata   (dev_req_wdata),
      .dev_req_priv    (dev_req_priv),
      .dev_rsp_valid   (dev_rsp_valid),
      .em_valid        (em_valid),
      .em_pc           (em_pc),
      .em_next_pc      (em_next_pc),
      .em_insn         (em_insn),
      .em_exc          (em_exc),
      .em_exc_kind     (em_exc_kind),
      .em_rd           (em_rd),
      .em_rd_we        (em_rd_we),
      .em_late         (em_late),
      .em_result       (em_result),
      .em_addr         (em_addr),
      .em_store        (em_store),
      .em_size         (em_size),
      .em_unsigned     (em_unsigned),
      .em_amo          (em_amo),
      .em_lr           (em_lr),
      .em_sc           (em_sc),
      .em_accepted     (em_accepted),
      .em_got          (em_got),
      .em_data         (em_data),
      .em_err          (em_err),
      .em_csr          (em_csr),
      .em_csr_op       (em_csr_op),
      .em_csr_addr     (em_csr_addr),
      .em_csr_write    (em_csr_write),
      .em_input_read   (em_input_read),
      .em_mret         (em_mret),
      .em_dret         (em_dret),
      .em_wfi          (em_wfi),
      .em_fencei       (em_fencei),
      .m_exc           (m_exc),
      .m_exc_cause     (m_exc_cause),
      .m_exc_tval      (m_exc_tval),
      .m_load_tcm      (m_load_tcm),
      .m_write_tcm     (m_write_tcm),
      .m_dev           (m_dev),
      .m_outside       (m_outside),
      .m_sc_ok         (m_sc_ok),
      .m_rsp           (m_rsp),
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

  // writeback and retire
  cw_core_wb u_wb (
      .clk              (core_clk),
      .rst_n            (rst_n),
      .ctl_halt         (ctl_halt),
      .ctl_flush        (ctl_flush),
      .ctl_input_hold   (ctl_input_hold),
      .ckpt_freeze      (ckpt_freeze),
      .m_move           (m_move),
      .m_convert        (m_convert),
      .take_kind        (take_kind),
      .take_cause       (take_cause),
      .em_pc            (em_pc),
      .em_next_pc       (em_next_pc),
      .em_insn          (em_insn),
      .em_exc           (em_exc),
      .em_exc_kind      (em_exc_kind),
      .em_rd            (em_rd),
      .em_rd_we         (em_rd_we),
      .em_late          (em_late),
      .em_result        (em_result),
      .em_addr          (em_addr),
      .em_store         (em_store),
      .em_size          (em_size),
      .em_unsigned      (em_unsigned),
      .em_amo           (em_amo),
      .em_lr            (em_lr),
      .em_sc            (em_sc),
      .em_got           (em_got),
      .em_data          (em_data),
      .em_err           (em_err),
      .em_csr           (em_csr),
      .em_csr_op        (em_csr_op),
      .em_csr_addr      (em_csr_addr),
      .em_csr_write     (em_csr_write),
      .em_input_read    (em_input_read),
      .em_mret          (em_mret),
      .em_dret          (em_dret),
      .em_wfi           (em_wfi),
      .em_fencei        (em_fencei),
      .m_exc            (m_exc),
      .m_exc_cause      (m_exc_cause),
      .m_exc_tval       (m_exc_tval),
      .m_load_tcm       (m_load_tcm),
      .m_write_tcm      (m_write_tcm),
      .m_dev            (m_dev),
      .m_sc_ok          (m_sc_ok),
      .m_rsp            (m_rsp),
      .lsu_w_accept     (lsu_w_accept),
      .lsu_w_read       (lsu_w_read),
      .lsu_rsp_live     (lsu_rsp_live),
      .dmem_rsp_rdata   (dmem_rsp_rdata),
      .dmem_rsp_err     (dmem_rsp_err),
      .dev_rsp_valid    (dev_rsp_valid),
      .dev_rsp_rdata    (dev_rsp_rdata),
      .dev_rsp_err      (dev_rsp_err),
      .irq_wake         (irq_wake),
      .replay_read_valid(replay_read_valid),
      .replay_read_value(replay_read_value),
      .csr_rd_data      (csr_rd_data),
      .csr_trap_target  (csr_trap_target),
      .csr_mepc         (csr_mepc),
      .csr_dpc          (csr_dpc),
      .csr_step         (csr_step),
      .mw_valid         (mw_valid),
      .mw_pc            (mw_pc),
      .mw_rd            (mw_rd),
      .mw_rd_we         (mw_rd_we),
      .mw_late          (mw_late),
      .mw_addr          (mw_addr),
      .mw_dev           (mw_dev),
      .mw_wfi           (mw_wfi),
      .mw_csr_addr      (mw_csr_addr),
      .w_wait_rsp       (w_wait_rsp),
      .w_done           (w_done),
      .w_retire         (w_retire),
      .w_rf_write       (w_rf_write),
      .w_value          (w_value),
      .w_target         (w_target),
      .w_trap_now       (w_trap_now),
      .w_trap_kind      (w_trap_kind),
      .w_trap_cause     (w_trap_cause),
      .w_trap_tval      (w_trap_tval),
      .w_trap_blocked   (w_trap_blocked),
      .w_input_held     (w_input_held),
      .w_lr_now         (w_lr_now),
      .w_sc_now         (w_sc_now),
      .w_mret           (w_mret),
      .w_dret           (w_dret),
      .flush_w          (flush_w),
      .csr_wr_en        (csr_wr_en),
      .csr_write_data   (csr_write_data),
      .csr_cycle_load   (csr_cycle_load),
      .ret_valid        (ret_valid),
      .ret_pc           (ret_pc),
      .ret_insn         (ret_insn),
      .ret_step         (ret_step),
      .ret_rd           (ret_rd),
      .ret_rd_we        (ret_rd_we),
      .ret_rd_data      (ret_rd_data),
      .ret_input_read   (ret_input_read),
      .ret_trap_kind    (ret_trap_kind),
      .ret_trap_cause   (ret_trap_cause),
      .ret_trap_tval    (ret_trap_tval)
  );

  cw_core_regfile u_regfile (
      .clk(core_clk),
      .rst_n(rst_n),
      .rf_rs1_addr(dec_rs1),
      .rf_rs1_data(rf_rs1_data),
      .rf_rs2_addr(dec_rs2),
      .rf_rs2_data(rf_rs2_data),
      .rf_write(w_rf_write),
      .rf_write_addr(mw_rd),
      .rf_write_data(w_value),
      .rf_restore(restore_valid && restore_index >= CW_ARCH_GPR_FIRST &&
          restore_index <= CW_ARCH_GPR_LAST),
      .rf_restore_addr(restore_index[CW_REG_IDX_W-1:0]),
      .rf_restore_data(restore_data),
      .rf_flat(rf_flat)
  );

  cw_core_csr u_csr (
      .clk              (core_clk),
      .rst_n            (rst_n),
      .cfg_boot_addr    (cfg_boot_addr),
      .cfg_debug_addr   (cfg_debug_addr),
      .cfg_hart_id      (cfg_hart_id[0]),
      .ctl_halt         (ctl_halt),
      .ctl_flush        (ctl_flush),
      .mtime            (mtime),
      .irq_ext          (irq_ext),
      .irq_timer        (irq_timer),
      .irq_soft         (irq_soft),
      .csr_rd_addr      (mw_csr_addr),
      .csr_rd_data      (csr_rd_data),
      .csr_wr_en        (csr_wr_en),
      .csr_wr_addr      (mw_csr_addr),
      .csr_wr_data      (csr_write_data),
      .csr_cycle_load   (csr_cycle_load),
      .csr_cycle_value  (replay_read_value),
      .ev_valid         (w_done),
      .ev_retire        (w_retire),
      .ev_target        (w_target),
      .ev_trap          (w_trap_now),
      .ev_trap_kind     (w_trap_kind),
      .ev_trap_cause    (w_trap_cause),
      .ev_trap_tval     (w_trap_tval),
      .ev_trap_pc       (mw_pc),
      .ev_mret          (w_mret),
      .ev_dret          (w_dret),
      .ev_lr            (w_lr_now),
      .ev_sc            (w_sc_now),
      .ev_addr          (mw_addr),
      .restore_valid    (restore_valid),
      .restore_index    (restore_index),
      .restore_data     (restore_data),
      .csr_pc           (csr_pc),
      .csr_priv         (csr_priv),
      .csr_debug_mode   (csr_debug_mode),
      .csr_mstatus_mie  (csr_mstatus_mie),
      .csr_mstatus_mprv (csr_mstatus_mprv),
      .csr_mstatus_mpp  (csr_mstatus_mpp),
      .csr_mstatus_tw   (csr_mstatus_tw),
      .csr_mie          (csr_mie),
      .csr_mcounteren   (csr_mcounteren),
      .csr_ebreakm      (csr_ebreakm),
      .csr_ebreaku      (csr_ebreaku),
      .csr_pmp_cfg      (csr_pmp_cfg),
      .csr_pmp_addr     (csr_pmp_addr),
      .csr_pmp_mask     (csr_pmp_mask),
      .csr_resv_valid   (csr_resv_valid),
      .csr_resv_addr    (csr_resv_addr),
      .csr_step         (csr_step),
      .csr_step_plus_one(csr_step_plus_one),
      .csr_trap_target  (csr_trap_target),
      .csr_mepc         (csr_mepc),
      .csr_dpc          (csr_dpc),
      .csr_booted       (csr_booted),
      .csr_arch_words   (csr_arch_words)
  );

  // checkpoint tap and signature, with the boot address as the pc until the core boots
  wire [CW_XLEN-1:0] boot_pc = {{(CW_XLEN - CW_ADDR_W) {1'b0}}, cfg_boot_addr};
  wire [CW_XLEN-1:0] arch_pc = csr_booted ? csr_pc : boot_pc;

  cw_core_ckpt u_ckpt (
      .clk            (core_clk),
      .rst_n          (rst_n),
      .ctl_flush      (ctl_flush),
      .ckpt_req       (ckpt_req),
      .ctl_tap        (ctl_tap),
      .ckpt_boundary  (ckpt_boundary),
      .ckpt_arch_words({csr_arch_words, rf_flat, arch_pc}),
      .ckpt_hold      (ckpt_hold),
      .ckpt_tap_valid (ckpt_tap_valid),
      .ckpt_tap_data  (ckpt_tap_data),
      .sig_value      (sig_value)
  );

  assign ckpt_freeze = ckpt_hold;

  // decode to execute
  task clear_decode_stage;
    begin
      de_valid <= 1'b0;
      de_pc <= {CW_XLEN{1'b0}};
      de_pc_next <= {CW_XLEN{1'b0}};
      de_insn <= {CW_INSN_W{1'b0}};
      de_exc <= 1'b0;
      de_exc_kind <= CW_TRAP_NONE;
      de_exc_cause <= {CW_CAUSE_W{1'b0}};
      de_exc_tval <= {CW_XLEN{1'b0}};
      de_rd <= {CW_REG_IDX_W{1'b0}};
      de_rd_we <= 1'b0;
      de_rs1 <= {CW_REG_IDX_W{1'b0}};
      de_rs2 <= {CW_REG_IDX_W{1'b0}};
      de_rs1_use <= 1'b0;
      de_rs2_use <= 1'b0;
      de_rs1_val <= {CW_XLEN{1'b0}};
      de_rs2_val <= {CW_XLEN{1'b0}};
      de_imm <= {CW_XLEN{1'b0}};
      de_alu_op <= CW_ALU_ADD;
      de_alu_word <= 1'b0;
      de_opa_pc <= 1'b0;
      de_opa_zero <= 1'b0;
      de_opb_imm <= 1'b0;
      de_branch <= 1'b0;
      de_funct3 <= {CW_FUNCT3_W{1'b0}};
      de_jal <= 1'b0;
      de_jalr <= 1'b0;
      de_load <= 1'b0;
      de_store <= 1'b0;
      de_mem_size <= {CW_SIZE_W{1'b0}};
      de_mem_unsigned <= 1'b0;
      de_amo_op <= CW_AMO_NONE;
      de_lr <= 1'b0;
      de_sc <= 1'b0;
      de_mul <= 1'b0;
      de_div <= 1'b0;
      de_md_op <= {CW_MD_OP_W{1'b0}};
      de_md_word <= 1'b0;
      de_csr <= 1'b0;
      de_csr_op <= {CW_CSR_OP_W{1'b0}};
      de_csr_imm <= 1'b0;
      de_csr_addr <= {CW_CSR_ADDR_W{1'b0}};
      de_csr_write <= 1'b0;
      de_input_read <= 1'b0;
      de_mret <= 1'b0;
      de_dret <= 1'b0;
      de_wfi <= 1'b0;
      de_fencei <= 1'b0;
      de_predicted <= 1'b0;
    end
  endtask

  always @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_decode_stage;
    end else if (ctl_flush) begin
      clear_decode_stage;
    end else if ((flush_w || m_convert || redirect_q || e_move) && !d_move) begin
      de_valid <= 1'b0;
    end else if (d_move) begin
      de_valid <= 1'b1;
      de_pc <= fd_pc;
      de_pc_next <= d_pc_next;
      de_insn <= fd_insn;
      de_exc <= d_exc;
      de_exc_kind <= d_exc ? d_exc_kind : CW_TRAP_NONE;
      de_exc_cause <= d_exc ? d_exc_cause : {CW_CAUSE_W{1'b0}};
      de_exc_tval <= d_exc ? d_exc_tval : {CW_XLEN{1'b0}};
      de_rd <= dec_rd;
      de_rd_we <= dec_rd_we && !fd_fault;
      de_rs1 <= dec_rs1;
      de_rs2 <= dec_rs2;
      de_rs1_use <= dec_rs1_use && !fd_fault;
      de_rs2_use <= dec_rs2_use && !fd_fault;
      de_rs1_val <= d_rs1_val;
      de_rs2_val <= d_rs2_val;
      de_imm <= dec_imm;
      de_alu_op <= dec_alu_op;
      de_alu_word <= dec_alu_word;
      de_opa_pc <= dec_opa_pc;
      de_opa_zero <= dec_opa_zero;
      de_opb_imm <= dec_opb_imm;
      de_branch <= dec_branch && !fd_fault;
      de_funct3 <= dec_funct3;
      de_jal <= dec_jal && !fd_fault;
      de_jalr <= dec_jalr && !fd_fault;
      de_load <= dec_load && !fd_fault;
      de_store <= dec_store && !fd_fault;
      de_mem_size <= dec_mem_size;
      de_mem_unsigned <= dec_mem_unsigned;
      de_amo_op <= fd_fault ? CW_AMO_NONE : dec_amo_op;
      de_lr <= dec_lr && !fd_fault;
      de_sc <= dec_sc && !fd_fault;
      de_mul <= dec_mul && !fd_fault;
      de_div <= dec_div && !fd_fault;
      de_md_op <= dec_md_op;
      de_md_word <= dec_md_word;
      de_csr <= dec_csr && !fd_fault;
      de_csr_op <= dec_csr_op;
      de_csr_imm <= dec_csr_imm;
      de_csr_addr <= dec_csr_addr;
      de_csr_write <= dec_csr_write && !fd_fault;
      de_input_read <= dec_input_read && !fd_fault;
      de_mret <= dec_mret && !fd_fault;
      de_dret <= dec_dret && !fd_fault;
      de_wfi <= dec_wfi && !fd_fault;
      de_fencei <= dec_fencei && !fd_fault;
      de_predicted <= d_predict;
    end else begin
      // refresh the operands while held so a producer leaving writeback is not lost
      de_rs1_val <= ex_rs1;
      de_rs2_val <= ex_rs2;
    end
  end

  // multiply and divide completion capture
  always @(posedge core_clk or negedge rst_n) begin
    if (!rst_n) begin
      e_md_started_q <= 1'b0;
      e_md_have_q <= 1'b0;
      e_md_result_q <= {CW_XLEN{1'b0}};
    end else if (md_kill || e_move || redirect_q) begin
      e_md_started_q <= 1'b0;
      e_md_have_q <= 1'b0;
      e_md_result_q <= {CW_XLEN{1'b0}};
    end else begin
      if (mul_start || div_start) e_md_started_q <= 1'b1;
      if (md_done_now) begin
        e_md_have_q   <= 1'b1;
        e_md_result_q <= mul_result | div_result;
      end
    end
  end

  // status
  assign stat_priv = csr_priv;
  assign stat_debug_mode = csr_debug_mode;
  assign stat_wfi = mw_valid && mw_wfi;

endmodule
