module cw_core (
    clk,
    rst_n,
    cfg_boot_addr,
    cfg_debug_addr,
    cfg_hart_id,
    ctl_halt,
    ctl_flush,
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

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // configuration, static while the core runs
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire [CW_ADDR_W-1:0] cfg_debug_addr;
  input wire [CW_XLEN-1:0] cfg_hart_id;

  // hold: boot hold, rollback and safe state
  input wire ctl_halt;
  input wire ctl_flush;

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
  output wire [1:0] stat_priv;
  output wire stat_debug_mode;
  output wire stat_wfi;
  output wire stat_idle;

  localparam CSR_WORDS = CW_ARCH_WORDS - CW_ARCH_MODE;
  localparam REGS = 32;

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

  // csr unit outputs
  wire [CW_XLEN-1:0] csr_pc;
  wire [1:0] csr_priv;
  wire csr_debug_mode;
  wire csr_mstatus_mie;
  wire csr_mstatus_mprv;
  wire [1:0] csr_mstatus_mpp;
  wire csr_mstatus_tw;
  wire [CW_XLEN-1:0] csr_mie;
  wire [CW_COUNTER_W-1:0] csr_mcounteren;
  wire csr_ebreakm;
  wire csr_ebreaku;
  wire [CW_PMP_CFG_ALL_W-1:0] csr_pmp_cfg;
  wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_addr;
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

  // checkpoint control
  wire ckpt_freeze;
  wire ckpt_boundary;

  // pipeline control, resolved further down
  wire flush_w;
  wire m_convert;
  wire m_move;
  wire e_move;
  wire d_move;
  wire w_done;
  wire w_accept;
  wire kill_rsp;
  wire [CW_XLEN-1:0] w_target;
  wire dreq_free;
  wire dreq_m_accept_now;
  wire dreq_w_accept_now;
  wire dreq_w_pending;
  wire dreq_w_read;
  wire dev_free;
  wire dev_busy;
  wire rsp_live;
  wire lsu_busy;

  // stage registers
  reg redirect_q;
  reg [CW_XLEN-1:0] redirect_pc_q;
  reg predict_q;
  reg [CW_XLEN-1:0] predict_pc_q;
  reg de_predicted;
  reg restart_q;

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
  reg [CW_XLEN-1:0] de_rs1_val;
  reg [CW_XLEN-1:0] de_rs2_val;
  reg [CW_XLEN-1:0] de_imm;
  reg [CW_ALU_OP_W-1:0] de_alu_op;
  reg de_alu_word;
  reg de_opa_pc;
  reg de_opa_zero;
  reg de_opb_imm;
  reg de_branch;
  reg [2:0] de_funct3;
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

  reg em_valid;
  reg [CW_XLEN-1:0] em_pc;
  reg [CW_XLEN-1:0] em_next_pc;
  reg [CW_INSN_W-1:0] em_insn;
  reg em_exc;
  reg [CW_TRAP_KIND_W-1:0] em_exc_kind;
  reg [CW_CAUSE_W-1:0] em_exc_cause;
  reg [CW_XLEN-1:0] em_exc_tval;
  reg [CW_REG_IDX_W-1:0] em_rd;
  reg em_rd_we;
  reg em_late;
  reg [CW_XLEN-1:0] em_result;
  reg [CW_XLEN-1:0] em_addr;
  reg [CW_XLEN-1:0] em_wdata;
  reg em_load;
  reg em_store;
  reg [CW_SIZE_W-1:0] em_size;
  reg em_unsigned;
  reg [CW_AMO_OP_W-1:0] em_amo_op;
  reg em_lr;
  reg em_sc;
  reg em_tcm;
  reg em_dev;
  reg em_issued;
  reg em_accepted;
  reg em_got;
  reg [CW_XLEN-1:0] em_data;
  reg em_err;
  reg em_csr;
  reg [CW_CSR_OP_W-1:0] em_csr_op;
  reg [CW_CSR_ADDR_W-1:0] em_csr_addr;
  reg em_csr_write;
  reg em_input_read;
  reg em_mret;
  reg em_dret;
  reg em_wfi;
  reg em_fencei;

  reg mw_valid;
  reg [CW_XLEN-1:0] mw_pc;
  reg [CW_XLEN-1:0] mw_next_pc;
  reg [CW_INSN_W-1:0] mw_insn;
  reg mw_exc;
  reg [CW_TRAP_KIND_W-1:0] mw_exc_kind;
  reg [CW_CAUSE_W-1:0] mw_exc_cause;
  reg [CW_XLEN-1:0] mw_exc_tval;
  reg [CW_REG_IDX_W-1:0] mw_rd;
  reg mw_rd_we;
  reg mw_late;
  reg [CW_XLEN-1:0] mw_result;
  reg [CW_XLEN-1:0] mw_addr;
  reg [CW_SIZE_W-1:0] mw_size;
  reg mw_unsigned;
  reg mw_load_tcm;
  reg mw_write_tcm;
  reg mw_amo;
  reg mw_amo_accepted;
  reg mw_lr;
  reg mw_sc;
  reg mw_sc_ok;
  reg mw_dev;
  reg mw_dev_write;
  reg mw_got;
  reg [CW_XLEN-1:0] mw_data;
  reg mw_err;
  reg mw_csr;
  reg [CW_CSR_OP_W-1:0] mw_csr_op;
  reg [CW_CSR_ADDR_W-1:0] mw_csr_addr;
  reg mw_csr_write;
  reg mw_input_read;
  reg mw_mret;
  reg mw_dret;
  reg mw_wfi;
  reg mw_serialize;

  // retire port register
  reg ret_valid_q;
  reg [CW_XLEN-1:0] ret_pc_q;
  reg [CW_INSN_W-1:0] ret_insn_q;
  reg [CW_STEP_W-1:0] ret_step_q;
  reg [CW_REG_IDX_W-1:0] ret_rd_q;
  reg ret_rd_we_q;
  reg [CW_XLEN-1:0] ret_rd_data_q;
  reg ret_input_read_q;
  reg [CW_TRAP_KIND_W-1:0] ret_trap_kind_q;
  reg [CW_CAUSE_W-1:0] ret_trap_cause_q;
  reg [CW_XLEN-1:0] ret_trap_tval_q;

  // fetch

  wire restart_go = restart_q && !ctl_halt && csr_booted;
  wire fetch_redirect = flush_w || restart_go || redirect_q || predict_q;
  reg [CW_XLEN-1:0] fetch_redirect_pc;

  always @(*) begin
    if (flush_w) fetch_redirect_pc = w_target;
    else if (restart_go) fetch_redirect_pc = csr_pc;
    else if (redirect_q) fetch_redirect_pc = redirect_pc_q;
    else fetch_redirect_pc = predict_pc_q;
  end
  wire fd_valid;
  wire [CW_XLEN-1:0] fd_pc;
  wire [CW_INSN_W-1:0] fd_insn;
  wire fd_compressed;
  wire fd_fault;
  wire fd_fault_upper;
  wire fetch_busy;

  cw_core_fetch u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .fetch_flush      (ctl_flush),
      .fetch_enable     (!ctl_halt && (!restart_q || csr_booted)),
      .fetch_redirect   (fetch_redirect),
      .fetch_redirect_pc(fetch_redirect_pc),
      .fetch_priv       (csr_priv),
      .fetch_pmp_cfg    (csr_pmp_cfg),
      .fetch_pmp_addr   (csr_pmp_addr),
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b1;
    end else if (ctl_flush) begin
      restart_q <= 1'b1;
    end else if (restart_go) begin
      restart_q <= 1'b0;
    end
  end

  // decode

  wire [CW_REG_IDX_W-1:0] dec_rd;
  wire dec_rd_we;
  wire [CW_REG_IDX_W-1:0] dec_rs1;
  wire [CW_REG_IDX_W-1:0] dec_rs2;
  wire dec_rs1_use;
  wire dec_rs2_use;
  wire [2:0] dec_funct3;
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
  wire [(REGS-1)*CW_XLEN-1:0] rf_flat;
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

  // load-use and late-result hazards
  wire de_late = de_load || de_lr || de_sc || de_csr || (de_amo_op != CW_AMO_NONE);
  wire e_live = de_valid && !redirect_q;

  function hazard_on;
    input [CW_REG_IDX_W-1:0] source;
    input use_source;
    begin
      hazard_on = use_source && (source != 5'd0) && (
          (e_live && de_rd_we && de_late && de_rd == source) ||
          (em_valid && em_rd_we && em_late && em_rd == source) ||
          (mw_valid && mw_rd_we && mw_late && mw_rd == source && !(w_rf_write)));
    end
  endfunction

  wire d_hazard = !fd_fault && (hazard_on(dec_rs1, dec_rs1_use) || hazard_on(dec_rs2, dec_rs2_use));
  wire e_accept;

  assign d_move = fd_valid && e_accept && !d_hazard && !ckpt_freeze && !ctl_halt && !flush_w &&
      !m_convert && !redirect_q && !predict_q;

  // static prediction: jal and backward branches are taken, the redirect is registered
  wire d_predict = d_move && !d_exc && (dec_jal || (dec_branch && dec_imm[CW_XLEN-1]));
  wire [CW_XLEN-1:0] d_predict_pc = fd_pc + dec_imm;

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

  cw_core_exec u_exec (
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
      .mw_fwd_valid   (mw_valid && mw_rd_we && !mw_late),
      .mw_fwd_rd      (mw_rd),
      .mw_fwd_value   (mw_result),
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
    if (de_exc) e_exc_cause = de_exc_cause;
    else if (ex_misaligned)
      e_exc_cause = e_mem_store_class ? CW_EXC_STORE_MISALIGNED : CW_EXC_LOAD_MISALIGNED;
    else e_exc_cause = e_mem_store_class ? CW_EXC_STORE_ACCESS : CW_EXC_LOAD_ACCESS;
  end
  wire [CW_XLEN-1:0] e_exc_tval = de_exc ? de_exc_tval : ex_agen;

  // multiply and divide hold the instruction in execute
  wire mul_done;
  wire [CW_XLEN-1:0] mul_result;
  wire div_busy;
  wire div_done;
  wire [CW_XLEN-1:0] div_result;
  wire md_kill = ctl_flush || flush_w || m_convert;
  wire mul_start = e_live && de_mul && !e_md_started_q && !md_kill;
  wire div_start = e_live && de_div && !e_md_started_q && !div_busy && !md_kill;
  wire md_done_now = e_md_started_q && (mul_done || div_done);
  wire e_md_ready = !(de_mul || de_div) || e_md_have_q || md_done_now;
  wire [CW_XLEN-1:0] md_value = e_md_have_q ? e_md_result_q : (mul_result | div_result);

  cw_core_mul u_mul (
      .clk       (clk),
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
      .clk       (clk),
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

  wire [CW_XLEN-1:0] e_result = (de_jal || de_jalr) ? de_pc_next : ((de_mul || de_div) ? md_value : ex_alu_result);
  wire e_load_tcm = (de_load || de_lr) && ex_tcm && !e_exc;
  wire e_mispredict = (ex_taken != de_predicted);
  wire [CW_XLEN-1:0] e_correct_pc = ex_taken ? ex_target : de_pc_next;
  wire m_accept;

  assign e_move   = e_live && m_accept && e_md_ready && !ckpt_freeze && !flush_w && !m_convert;
  assign e_accept = !e_live || e_move;

  // memory

  wire priv_effective_m = (csr_mstatus_mprv && !csr_debug_mode) ? (csr_mstatus_mpp == CW_PRIV_M) :
      (csr_priv == CW_PRIV_M);
  wire [1:0] priv_effective = priv_effective_m ? CW_PRIV_M : CW_PRIV_U;
  wire em_amo = (em_amo_op != CW_AMO_NONE);
  wire em_memop = em_load || em_store || em_amo || em_lr || em_sc;
  wire pmp_fault;

  cw_core_pmp u_pmp_data (
      .pmp_cfg  (csr_pmp_cfg),
      .pmp_addr (csr_pmp_addr),
      .chk_addr (em_addr),
      .chk_size (em_size),
      .chk_read (em_load || em_lr || em_amo),
      .chk_write(em_store || em_sc || em_amo),
      .chk_exec (1'b0),
      .chk_priv (priv_effective),
      .chk_fault(pmp_fault)
  );

  wire m_pmp_fault = em_memop && !em_exc && pmp_fault;
  wire m_exc = em_exc || m_pmp_fault;
  wire [CW_CAUSE_W-1:0] m_exc_cause = em_exc ? em_exc_cause :
      ((em_load || em_lr) ? CW_EXC_LOAD_ACCESS : CW_EXC_STORE_ACCESS);
  wire [CW_XLEN-1:0] m_exc_tval = em_exc ? em_exc_tval : em_addr;

  // reservation as it will be after the writeback instruction
  wire w_retire;
  wire w_lr_now = w_retire && mw_lr;
  wire w_sc_now = w_retire && mw_sc;
  wire resv_valid_next = w_lr_now || (csr_resv_valid && !w_sc_now);
  wire [CW_XLEN-1:0] resv_addr_next = w_lr_now ? mw_addr : csr_resv_addr;
  wire m_sc_ok = resv_valid_next && (resv_addr_next == em_addr);

  wire m_load_tcm = (em_load || em_lr) && em_tcm && !m_exc;
  wire m_write_tcm = (em_store || em_amo || (em_sc && m_sc_ok)) && em_tcm && !m_exc;
  wire m_dev = em_dev && (em_load || em_store) && !m_exc;
  wire m_outside = m_dev || em_wfi || ((em_store || em_amo || em_sc) && em_tcm);

  wire trap_block = ckpt_freeze || ckpt_req || ctl_halt;

  // during a checkpoint freeze only instructions that finish in one writeback cycle leave memory
  reg m_can_move;
  always @(*) begin
    if (m_exc) m_can_move = !trap_block;
    else if (m_load_tcm) m_can_move = (em_accepted || dreq_m_accept_now) && !ckpt_freeze;
    else if (m_write_tcm) m_can_move = dreq_free && !ckpt_freeze;
    else if (m_dev) m_can_move = dev_free && !ckpt_freeze;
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
  wire live_take = !replay_active && (live_debug || (irq_enabled && (irq_pending != {CW_XLEN{1'b0}})));
  wire w_event;
  wire replay_step_hit = w_event ? (replay_event_step == csr_step_plus_one) : (replay_event_step == csr_step);
  wire replay_take = replay_active && replay_event_valid && replay_step_hit;
  reg [CW_TRAP_KIND_W-1:0] take_kind;
  reg [CW_CAUSE_W-1:0] take_cause;

  always @(*) begin
    if (replay_active) begin
      take_kind = (replay_event_kind == CW_REPLAY_DEBUG) ? CW_TRAP_DEBUG : CW_TRAP_INTERRUPT;
      take_cause = (replay_event_kind == CW_REPLAY_DEBUG) ? CW_DEBUG_CAUSE_HALTREQ : replay_event_cause;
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

  assign m_convert = em_valid && w_accept && !flush_w && !trap_block && !dev_busy && (live_take || replay_take);
  // an instruction due for a replayed trap never retires, it waits until the trap can be taken
  wire m_replay_hold = replay_take;
  assign m_move   = em_valid && !m_convert && w_accept && !flush_w && m_can_move && !m_replay_hold;
  assign m_accept = !em_valid || m_move || m_convert;
  wire m_store_issue = m_move && m_write_tcm;
  wire m_load_issue = em_valid && m_load_tcm && !em_issued && dreq_free && !flush_w && !m_convert;
  wire e_load_issue = e_move && e_load_tcm && dreq_free && !m_store_issue;
  wire m_drop = m_convert || (m_move && m_exc);
  assign kill_rsp = flush_w || m_drop;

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
      .lsu_free        (dreq_free),
      .lsu_m_accept    (dreq_m_accept_now),
      .lsu_w_accept    (dreq_w_accept_now),
      .lsu_w_pending   (dreq_w_pending),
      .lsu_w_read      (dreq_w_read),
      .lsu_dev_free    (dev_free),
      .lsu_dev_busy    (dev_busy),
      .lsu_rsp_live    (rsp_live),
      .lsu_busy        (lsu_busy)
  );

  // writeback

  wire w_wait_rsp = mw_valid && (mw_load_tcm || (mw_amo && mw_amo_accepted)) && !mw_got;
  wire rsp_to_w = rsp_live && w_wait_rsp;
  wire rsp_to_m = rsp_live && !w_wait_rsp;
  wire dev_rsp_to_w = mw_valid && mw_dev && dev_rsp_valid;

  wire w_have_rsp = mw_got || rsp_to_w || dev_rsp_to_w;
  wire [CW_XLEN-1:0] w_rsp_data = mw_got ? mw_data : (mw_dev ? dev_rsp_rdata : dmem_rsp_rdata);
  wire w_rsp_err = mw_got ? mw_err : (mw_dev ? dev_rsp_err : dmem_rsp_err);
  wire w_wake = (irq_pending != {CW_XLEN{1'b0}}) || live_debug || replay_active;

  // the replay unit follows the retire port, so an input read waits two cycles after the previous one
  reg [1:0] input_read_history_q;
  wire input_read_recent = |input_read_history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_read_history_q <= 2'b00;
    end else if (ctl_flush) begin
      input_read_history_q <= 2'b00;
    end else begin
      input_read_history_q <= {input_read_history_q[0], w_retire && mw_input_read};
    end
  end

  reg w_ready;
  always @(*) begin
    if (mw_exc) w_ready = 1'b1;
    else if (mw_load_tcm || mw_amo || mw_dev) w_ready = w_have_rsp;
    else if (mw_write_tcm) w_ready = dreq_w_accept_now;
    else if (mw_wfi) w_ready = w_wake;
    else if (mw_input_read) w_ready = !input_read_recent;
    else w_ready = 1'b1;
  end

  wire w_err_trap = (mw_load_tcm || mw_amo || mw_dev) && w_have_rsp && w_rsp_err;
  wire w_trap = mw_exc || w_err_trap;
  // a response that would trap during a freeze or halt waits in the capture register
  wire w_trap_blocked = w_err_trap && (ckpt_freeze || ctl_halt);

  assign w_done   = mw_valid && w_ready && !w_trap_blocked;
  assign w_event  = w_done;
  assign w_accept = !mw_valid || w_done;
  wire w_trap_now = w_done && w_trap;
  assign w_retire = w_done && !w_trap;
  assign flush_w  = w_done && (w_trap || mw_mret || mw_dret || mw_serialize);

  wire [CW_TRAP_KIND_W-1:0] w_trap_kind = mw_exc ? mw_exc_kind : CW_TRAP_EXCEPTION;
  wire [CW_CAUSE_W-1:0] w_trap_cause = mw_exc ? mw_exc_cause :
      ((mw_amo || (mw_dev && mw_dev_write)) ? CW_EXC_STORE_ACCESS : CW_EXC_LOAD_ACCESS);
  wire [CW_XLEN-1:0] w_trap_tval = mw_exc ? mw_exc_tval : mw_addr;

  // csr read-modify-write
  wire input_replayed = mw_input_read && replay_read_valid;
  wire [CW_XLEN-1:0] csr_value = input_replayed ? replay_read_value : csr_rd_data;
  reg [CW_XLEN-1:0] csr_write_data;
  always @(*) begin
    case (mw_csr_op)
      CW_CSR_OP_RS: csr_write_data = csr_rd_data | mw_result;
      CW_CSR_OP_RC: csr_write_data = csr_rd_data & ~mw_result;
      default: csr_write_data = mw_result;
    endcase
  end

  // result selection
  reg [CW_XLEN-1:0] w_value_sel;
  always @(*) begin
    if (mw_load_tcm || mw_amo || mw_dev)
      w_value_sel = load_extend(w_rsp_data, mw_addr[2:0], mw_size, mw_unsigned);
    else if (mw_sc) w_value_sel = {{(CW_XLEN - 1) {1'b0}}, !mw_sc_ok};
    else if (mw_csr) w_value_sel = csr_value;
    else w_value_sel = mw_result;
  end

  assign w_value = w_value_sel;
  assign w_rf_write = w_retire && mw_rd_we && (mw_rd != 5'd0);
  assign w_target = w_trap ? csr_trap_target : (mw_mret ? csr_mepc : (mw_dret ? csr_dpc : mw_next_pc));

  cw_core_regfile u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .rf_rs1_addr(dec_rs1),
      .rf_rs1_data(rf_rs1_data),
      .rf_rs2_addr(dec_rs2),
      .rf_rs2_data(rf_rs2_data),
      .rf_write(w_rf_write),
      .rf_write_addr(mw_rd),
      .rf_write_data(w_value),
      .rf_restore     (restore_valid && restore_index >= CW_ARCH_GPR_FIRST && restore_index <= CW_ARCH_GPR_LAST),
      .rf_restore_addr(restore_index[CW_REG_IDX_W-1:0]),
      .rf_restore_data(restore_data),
      .rf_flat(rf_flat)
  );

  cw_core_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_boot_addr    (cfg_boot_addr),
      .cfg_debug_addr   (cfg_debug_addr),
      .cfg_hart_id      (cfg_hart_id),
      .ctl_halt         (ctl_halt),
      .mtime            (mtime),
      .csr_mip          (mip_live),
      .csr_rd_addr      (mw_csr_addr),
      .csr_rd_data      (csr_rd_data),
      .csr_wr_en        (w_retire && mw_csr && mw_csr_write),
      .csr_wr_addr      (mw_csr_addr),
      .csr_wr_data      (csr_write_data),
      .ev_valid         (w_event),
      .ev_retire        (w_retire),
      .ev_target        (w_target),
      .ev_trap          (w_trap_now),
      .ev_trap_kind     (w_trap_kind),
      .ev_trap_cause    (w_trap_cause),
      .ev_trap_tval     (w_trap_tval),
      .ev_trap_pc       (mw_pc),
      .ev_mret          (w_retire && mw_mret),
      .ev_dret          (w_retire && mw_dret),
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

  // checkpoint tap and signature

  wire m_frozen_kind = m_exc || m_outside || m_load_tcm || m_replay_hold;
  wire w_outside = mw_dev || mw_wfi || (dreq_w_pending && !dmem_req_ready);
  assign ckpt_boundary = mw_valid ? (!w_done && (w_outside || w_trap_blocked)) : (!em_valid || m_frozen_kind);

  cw_core_ckpt u_ckpt (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_flush      (ctl_flush),
      .ckpt_req       (ckpt_req),
      .ckpt_boundary  (ckpt_boundary),
      .ckpt_arch_words({csr_arch_words, rf_flat, csr_pc}),
      .ckpt_hold      (ckpt_hold),
      .ckpt_tap_valid (ckpt_tap_valid),
      .ckpt_tap_data  (ckpt_tap_data),
      .sig_value      (sig_value)
  );

  assign ckpt_freeze = ckpt_hold;

  // stage registers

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
      de_rs1_val <= {CW_XLEN{1'b0}};
      de_rs2_val <= {CW_XLEN{1'b0}};
      de_imm <= {CW_XLEN{1'b0}};
      de_alu_op <= CW_ALU_ADD;
      de_alu_word <= 1'b0;
      de_opa_pc <= 1'b0;
      de_opa_zero <= 1'b0;
      de_opb_imm <= 1'b0;
      de_branch <= 1'b0;
      de_funct3 <= 3'd0;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_decode_stage;
    end else if (ctl_flush) begin
      clear_decode_stage;
    end else if (((flush_w || m_convert || redirect_q || e_move) && !d_move)) begin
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
  always @(posedge clk or negedge rst_n) begin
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
      em_result <= de_csr ? (de_csr_imm ? {{(CW_XLEN - CW_REG_IDX_W) {1'b0}}, de_rs1} : ex_rs1) : e_result;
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
      if (dreq_m_accept_now) em_accepted <= 1'b1;
      if (rsp_to_m) begin
        em_got  <= 1'b1;
        em_data <= dmem_rsp_rdata;
        em_err  <= dmem_rsp_err;
      end
    end
  end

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
    end else if (((flush_w || w_done) && !m_into_w)) begin
      mw_valid <= 1'b0;
    end else if (m_into_w) begin
      mw_valid <= 1'b1;
      mw_pc <= em_pc;
      mw_next_pc <= em_next_pc;
      mw_insn <= m_convert ? {CW_INSN_W{1'b0}} : em_insn;
      mw_exc <= m_convert || m_exc;
      mw_exc_kind <= m_convert ? take_kind : (em_exc ? em_exc_kind : (m_exc ? CW_TRAP_EXCEPTION : CW_TRAP_NONE));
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
      mw_got <= (em_got || rsp_to_m) && !m_convert;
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
      if (dreq_w_accept_now && dreq_w_read) mw_amo_accepted <= 1'b1;
      if (rsp_to_w || dev_rsp_to_w) begin
        mw_got  <= 1'b1;
        mw_data <= w_rsp_data;
        mw_err  <= w_rsp_err;
      end
    end
  end

  // idle: no memory traffic in flight and nothing left that can complete, so a flush is safe
  wire traffic = fetch_busy || lsu_busy;
  wire w_settled = !mw_valid || (mw_wfi && !w_done) || w_trap_blocked;
  wire w_stuck = mw_valid && !w_done && w_settled;
  wire m_settled = em_valid ? (((m_exc || m_replay_hold) && trap_block) || w_stuck) : !de_valid;
  reg  stat_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_idle_q <= 1'b0;
    end else if (ctl_flush) begin
      stat_idle_q <= 1'b0;
    end else begin
      stat_idle_q <= !traffic && w_settled && m_settled;
    end
  end

  // retire port

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_pc_q <= {CW_XLEN{1'b0}};
      ret_insn_q <= {CW_INSN_W{1'b0}};
      ret_step_q <= {CW_STEP_W{1'b0}};
      ret_rd_q <= {CW_REG_IDX_W{1'b0}};
      ret_rd_we_q <= 1'b0;
      ret_rd_data_q <= {CW_XLEN{1'b0}};
      ret_input_read_q <= 1'b0;
      ret_trap_kind_q <= CW_TRAP_NONE;
      ret_trap_cause_q <= {CW_CAUSE_W{1'b0}};
      ret_trap_tval_q <= {CW_XLEN{1'b0}};
    end else if (ctl_flush || !w_event) begin
      ret_valid_q <= 1'b0;
      ret_pc_q <= {CW_XLEN{1'b0}};
      ret_insn_q <= {CW_INSN_W{1'b0}};
      ret_step_q <= {CW_STEP_W{1'b0}};
      ret_rd_q <= {CW_REG_IDX_W{1'b0}};
      ret_rd_we_q <= 1'b0;
      ret_rd_data_q <= {CW_XLEN{1'b0}};
      ret_input_read_q <= 1'b0;
      ret_trap_kind_q <= CW_TRAP_NONE;
      ret_trap_cause_q <= {CW_CAUSE_W{1'b0}};
      ret_trap_tval_q <= {CW_XLEN{1'b0}};
    end else begin
      ret_valid_q <= 1'b1;
      ret_pc_q <= mw_pc;
      ret_insn_q <= (w_trap_now && w_trap_kind != CW_TRAP_EXCEPTION) ? {CW_INSN_W{1'b0}} : mw_insn;
      ret_step_q <= csr_step;
      ret_rd_q <= w_rf_write ? mw_rd : {CW_REG_IDX_W{1'b0}};
      ret_rd_we_q <= w_rf_write;
      ret_rd_data_q <= w_rf_write ? w_value : {CW_XLEN{1'b0}};
      ret_input_read_q <= w_retire && mw_input_read;
      ret_trap_kind_q <= w_trap_now ? w_trap_kind : CW_TRAP_NONE;
      ret_trap_cause_q <= w_trap_now ? w_trap_cause : {CW_CAUSE_W{1'b0}};
      ret_trap_tval_q <= w_trap_now ? w_trap_tval : {CW_XLEN{1'b0}};
    end
  end

  // outputs

  assign ret_valid = ret_valid_q;
  assign ret_pc = ret_pc_q;
  assign ret_insn = ret_insn_q;
  assign ret_step = ret_step_q;
  assign ret_rd = ret_rd_q;
  assign ret_rd_we = ret_rd_we_q;
  assign ret_rd_data = ret_rd_data_q;
  assign ret_input_read = ret_input_read_q;
  assign ret_trap_kind = ret_trap_kind_q;
  assign ret_trap_cause = ret_trap_cause_q;
  assign ret_trap_tval = ret_trap_tval_q;

  assign stat_priv = csr_priv;
  assign stat_debug_mode = csr_debug_mode;
  assign stat_wfi = mw_valid && mw_wfi;
  assign stat_idle = stat_idle_q;

endmodule
