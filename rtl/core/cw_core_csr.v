module cw_core_csr (
    clk,
    rst_n,
    cfg_boot_addr,
    cfg_debug_addr,
    cfg_hart_id,
    ctl_halt,
    ctl_flush,
    mtime,
    irq_ext,
    irq_timer,
    irq_soft,
    csr_rd_addr,
    csr_rd_data,
    csr_wr_en,
    csr_wr_addr,
    csr_wr_data,
    csr_cycle_load,
    csr_cycle_value,
    ev_valid,
    ev_retire,
    ev_target,
    ev_trap,
    ev_trap_kind,
    ev_trap_cause,
    ev_trap_tval,
    ev_trap_pc,
    ev_mret,
    ev_dret,
    ev_lr,
    ev_sc,
    ev_addr,
    restore_valid,
    restore_index,
    restore_data,
    csr_pc,
    csr_priv,
    csr_debug_mode,
    csr_mstatus_mie,
    csr_mstatus_mprv,
    csr_mstatus_mpp,
    csr_mstatus_tw,
    csr_mie,
    csr_mcounteren,
    csr_ebreakm,
    csr_ebreaku,
    csr_pmp_cfg,
    csr_pmp_addr,
    csr_pmp_mask,
    csr_resv_valid,
    csr_resv_addr,
    csr_step,
    csr_step_plus_one,
    csr_trap_target,
    csr_mepc,
    csr_dpc,
    csr_booted,
    csr_arch_words
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  localparam CSR_WORDS = CW_ARCH_WORDS - CW_ARCH_MODE;
  localparam [CW_PMP_CFG_W-1:0] PMP_CFG_MASK = 8'h9f;
  localparam PMP_GROUP_W = CW_CSR_ADDR_W - CW_PMP_IDX_W;
  localparam [PMP_GROUP_W-1:0] PMPADDR_GROUP = CW_CSR_PMPADDR0[CW_CSR_ADDR_W-1:CW_PMP_IDX_W];
  localparam [CW_XLEN-1:0] PC_ALIGN_MASK = ~64'd1;

  input wire clk;
  input wire rst_n;
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire [CW_ADDR_W-1:0] cfg_debug_addr;
  input wire cfg_hart_id;
  input wire ctl_halt;
  input wire ctl_flush;
  input wire [CW_XLEN-1:0] mtime;
  input wire irq_ext;
  input wire irq_timer;
  input wire irq_soft;

  input wire [CW_CSR_ADDR_W-1:0] csr_rd_addr;
  output reg [CW_XLEN-1:0] csr_rd_data;
  input wire csr_wr_en;
  input wire [CW_CSR_ADDR_W-1:0] csr_wr_addr;
  input wire [CW_XLEN-1:0] csr_wr_data;
  input wire csr_cycle_load;
  input wire [CW_XLEN-1:0] csr_cycle_value;

  input wire ev_valid;
  input wire ev_retire;
  input wire [CW_XLEN-1:0] ev_target;
  input wire ev_trap;
  input wire [CW_TRAP_KIND_W-1:0] ev_trap_kind;
  input wire [CW_CAUSE_W-1:0] ev_trap_cause;
  input wire [CW_XLEN-1:0] ev_trap_tval;
  input wire [CW_XLEN-1:0] ev_trap_pc;
  input wire ev_mret;
  input wire ev_dret;
  input wire ev_lr;
  input wire ev_sc;
  input wire [CW_XLEN-1:0] ev_addr;

  input wire restore_valid;
  input wire [CW_ARCH_IDX_W-1:0] restore_index;
  input wire [CW_XLEN-1:0] restore_data;

  output wire [CW_XLEN-1:0] csr_pc;
  output wire [CW_PRIV_W-1:0] csr_priv;
  output wire csr_debug_mode;
  output wire csr_mstatus_mie;
  output wire csr_mstatus_mprv;
  output wire [CW_PRIV_W-1:0] csr_mstatus_mpp;
  output wire csr_mstatus_tw;
  output wire [CW_XLEN-1:0] csr_mie;
  output wire [CW_COUNTER_W-1:0] csr_mcounteren;
  output wire csr_ebreakm;
  output wire csr_ebreaku;
  output wire [CW_PMP_CFG_ALL_W-1:0] csr_pmp_cfg;
  output wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_addr;
  output wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] csr_pmp_mask;
  output wire csr_resv_valid;
  output wire [CW_XLEN-1:0] csr_resv_addr;
  output wire [CW_STEP_W-1:0] csr_step;
  output wire [CW_STEP_W-1:0] csr_step_plus_one;
  output reg [CW_XLEN-1:0] csr_trap_target;
  output wire [CW_XLEN-1:0] csr_mepc;
  output wire [CW_XLEN-1:0] csr_dpc;
  output wire csr_booted;
  output wire [CSR_WORDS*CW_XLEN-1:0] csr_arch_words;

  // architectural state
  reg [CW_XLEN-1:0] pc_q;
  reg booted_q;
  reg [CW_PRIV_W-1:0] priv_q;
  reg debug_q;
  reg mie_bit_q;
  reg mpie_q;
  reg [CW_PRIV_W-1:0] mpp_q;
  reg mprv_q;
  reg tw_q;
  reg [CW_XLEN-1:0] mtvec_q;
  reg [CW_XLEN-1:0] mepc_q;
  reg [CW_XLEN-1:0] mcause_q;
  reg [CW_XLEN-1:0] mtval_q;
  reg [CW_XLEN-1:0] mscratch_q;
  reg [CW_XLEN-1:0] mie_q;
  reg [CW_COUNTER_W-1:0] mcounteren_q;
  reg inhibit_cy_q;
  reg inhibit_ir_q;
  reg [CW_PMP_CFG_ALL_W-1:0] pmpcfg_q;
  reg [CW_PMP_ADDR_W-1:0] pmpaddr_q[0:CW_PMP_ENTRIES-1];
  reg [CW_PMP_ADDR_W-1:0] pmpmask_q[0:CW_PMP_ENTRIES-1];
  reg [CW_XLEN-1:0] mcycle_q;
  reg [CW_XLEN-1:0] minstret_q;
  reg [CW_STEP_W-1:0] step_q;
  reg [CW_STEP_W-1:0] step_plus_one_q;
  reg resv_valid_q;
  reg [CW_XLEN-1:0] resv_addr_q;
  reg dcsr_ebreakm_q;
  reg dcsr_ebreaku_q;
  reg [CW_DCSR_CAUSE_W-1:0] dcsr_cause_q;
  reg [CW_PRIV_W-1:0] dcsr_prv_q;
  reg [CW_XLEN-1:0] dpc_q;
  reg [CW_XLEN-1:0] dscratch0_q;

  // assembled words
  wire [CW_XLEN-1:0] mode_word = {{(CW_XLEN - 4) {1'b0}}, resv_valid_q, debug_q, priv_q};
  wire [CW_XLEN-1:0] mstatus_word = {
    {(CW_XLEN - CW_MSTATUS_UXL_LSB - 2) {1'b0}},
    CW_MSTATUS_UXL_64,
    {(CW_MSTATUS_UXL_LSB - CW_MSTATUS_TW - 1) {1'b0}},
    tw_q,
    3'b000,
    mprv_q,
    4'b0000,
    mpp_q,
    3'b000,
    mpie_q,
    3'b000,
    mie_bit_q,
    3'b000
  };
  wire [CW_XLEN-1:0] mcounteren_word = {{(CW_XLEN - CW_COUNTER_W) {1'b0}}, mcounteren_q};
  wire [CW_XLEN-1:0] mcountinhibit_word = {
    {(CW_XLEN - CW_COUNTER_W) {1'b0}}, inhibit_ir_q, 1'b0, inhibit_cy_q
  };
  wire [CW_XLEN-1:0] dcsr_word = {
    {(CW_XLEN - 32) {1'b0}},
    CW_DCSR_XDEBUGVER,
    12'd0,
    dcsr_ebreakm_q,
    2'b00,
    dcsr_ebreaku_q,
    3'b000,
    dcsr_cause_q,
    4'd0,
    dcsr_prv_q
  };

  function [CW_XLEN-1:0] pmpaddr_word;
    input [CW_PMP_ADDR_W-1:0] value;
    pmpaddr_word = {{(CW_XLEN - CW_PMP_ADDR_W) {1'b0}}, value};
  endfunction

  // napot care bits, kept next to each pmpaddr so the checks need no carry chain
  function [CW_PMP_ADDR_W-1:0] napot_mask;
    input [CW_PMP_ADDR_W-1:0] value;
    napot_mask = ~(value ^ (value + 1'b1));
  endfunction

  function [CW_PRIV_W-1:0] legal_priv;
    input [CW_PRIV_W-1:0] value;
    legal_priv = (value == CW_PRIV_M) ? CW_PRIV_M : CW_PRIV_U;
  endfunction

  // pmpaddr decode
  wire rd_pmpaddr = csr_rd_addr[CW_CSR_ADDR_W-1:CW_PMP_IDX_W] == PMPADDR_GROUP;
  wire [CW_PMP_IDX_W-1:0] rd_pmp_entry = csr_rd_addr[CW_PMP_IDX_W-1:0];
  wire wr_pmpaddr = csr_wr_addr[CW_CSR_ADDR_W-1:CW_PMP_IDX_W] == PMPADDR_GROUP;
  wire [CW_PMP_IDX_W-1:0] wr_pmp_entry = csr_wr_addr[CW_PMP_IDX_W-1:0];
  wire [CW_PMP_IDX_W-1:0] restore_entry = restore_index[CW_PMP_IDX_W-1:0] -
      CW_ARCH_PMPADDR0[CW_PMP_IDX_W-1:0];

  // Read-only values are built here from their live bits, because a unit input that every
  // instance ties to a constant gets no port budget and is timed as a late arrival.
  wire [CW_XLEN-1:0] mip_word = {
    {(CW_XLEN - CW_IRQ_BIT_EXT - 1) {1'b0}}, irq_ext, 3'b000, irq_timer, 3'b000, irq_soft, 3'b000
  };
  wire [CW_XLEN-1:0] mhartid_word = {{(CW_XLEN - 1) {1'b0}}, cfg_hart_id};

  // csr read
  always @(*) begin
    csr_rd_data = {CW_XLEN{1'b0}};
    case (csr_rd_addr)
      CW_CSR_MSTATUS: csr_rd_data = mstatus_word;
      CW_CSR_MISA: csr_rd_data = CW_MISA_VALUE;
      CW_CSR_MIE: csr_rd_data = mie_q;
      CW_CSR_MTVEC: csr_rd_data = mtvec_q;
      CW_CSR_MCOUNTEREN: csr_rd_data = mcounteren_word;
      CW_CSR_MCOUNTINHIBIT: csr_rd_data = mcountinhibit_word;
      CW_CSR_MSCRATCH: csr_rd_data = mscratch_q;
      CW_CSR_MEPC: csr_rd_data = mepc_q;
      CW_CSR_MCAUSE: csr_rd_data = mcause_q;
      CW_CSR_MTVAL: csr_rd_data = mtval_q;
      CW_CSR_MIP: csr_rd_data = mip_word;
      CW_CSR_PMPCFG0: csr_rd_data = pmpcfg_q;
      CW_CSR_MCYCLE, CW_CSR_CYCLE: csr_rd_data = mcycle_q;
      CW_CSR_MINSTRET, CW_CSR_INSTRET: csr_rd_data = minstret_q;
      CW_CSR_TIME: csr_rd_data = mtime;
      CW_CSR_MHARTID: csr_rd_data = mhartid_word;
      CW_CSR_DCSR: csr_rd_data = dcsr_word;
      CW_CSR_DPC: csr_rd_data = dpc_q;
      CW_CSR_DSCRATCH0: csr_rd_data = dscratch0_q;
      default: begin
        if (rd_pmpaddr) begin
          csr_rd_data = pmpaddr_word(pmpaddr_q[rd_pmp_entry]);
        end
      end
    endcase
  end

  // trap vector
  wire trap_to_debug = (ev_trap_kind == CW_TRAP_DEBUG) || debug_q;
  wire [CW_XLEN-1:0] vector_base = {mtvec_q[CW_XLEN-1:2], 2'b00};

  always @(*) begin
    if (trap_to_debug) begin
      csr_trap_target = {{(CW_XLEN - CW_ADDR_W) {1'b0}}, cfg_debug_addr};
    end else if (ev_trap_kind == CW_TRAP_INTERRUPT && mtvec_q[0]) begin
      csr_trap_target = vector_base + {{(CW_XLEN - CW_CAUSE_W - 2) {1'b0}}, ev_trap_cause, 2'b00};
    end else begin
      csr_trap_target = vector_base;
    end
  end

  // pmp write rules
  reg [CW_PMP_CFG_ALL_W-1:0] pmpcfg_written;
  reg [CW_PMP_ENTRIES-1:0] pmpaddr_locked;
  integer e;

  always @(*) begin
    for (e = 0; e < CW_PMP_ENTRIES; e = e + 1) begin
      if (pmpcfg_q[e*CW_PMP_CFG_W+CW_PMP_L_BIT]) begin
        pmpcfg_written[e*CW_PMP_CFG_W+:CW_PMP_CFG_W] = pmpcfg_q[e*CW_PMP_CFG_W+:CW_PMP_CFG_W];
      end else begin
        pmpcfg_written[e*CW_PMP_CFG_W+:CW_PMP_CFG_W] =
            csr_wr_data[e*CW_PMP_CFG_W+:CW_PMP_CFG_W] & PMP_CFG_MASK;
        // write without read is reserved and reads back as no access
        if (!csr_wr_data[e*CW_PMP_CFG_W+CW_PMP_R_BIT]) begin
          pmpcfg_written[e*CW_PMP_CFG_W+CW_PMP_W_BIT] = 1'b0;
        end
      end
      pmpaddr_locked[e] = pmpcfg_q[e*CW_PMP_CFG_W+CW_PMP_L_BIT];
      if (e + 1 < CW_PMP_ENTRIES) begin
        if (pmpcfg_q[(e+1)*CW_PMP_CFG_W+CW_PMP_L_BIT] &&
            pmpcfg_q[(e+1)*CW_PMP_CFG_W+CW_PMP_A_LSB+:CW_PMP_A_W] == CW_PMP_A_TOR) begin
          pmpaddr_locked[e] = 1'b1;
        end
      end
    end
  end

  // write strobes
  wire restore_csr = restore_valid &&
      (restore_index == CW_ARCH_PC || restore_index >= CW_ARCH_MODE);
  wire wr_mcycle = csr_wr_en && csr_wr_addr == CW_CSR_MCYCLE;
  wire wr_minstret = csr_wr_en && csr_wr_addr == CW_CSR_MINSTRET;
  wire trap_machine = ev_trap && !trap_to_debug;
  // an instruction that writes mcountinhibit is counted by the value it writes
  wire inhibit_ir_next = (csr_wr_en && csr_wr_addr == CW_CSR_MCOUNTINHIBIT) ?
      csr_wr_data[CW_COUNTER_IR] : inhibit_ir_q;
  wire trap_debug_entry = ev_trap && (ev_trap_kind == CW_TRAP_DEBUG) && !debug_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q <= {CW_XLEN{1'b0}};
      booted_q <= 1'b0;
      priv_q <= CW_PRIV_M;
      debug_q <= 1'b0;
      mie_bit_q <= 1'b0;
      mpie_q <= 1'b0;
      mpp_q <= CW_PRIV_U;
      mprv_q <= 1'b0;
      tw_q <= 1'b0;
      mtvec_q <= {CW_XLEN{1'b0}};
      mepc_q <= {CW_XLEN{1'b0}};
      mcause_q <= {CW_XLEN{1'b0}};
      mtval_q <= {CW_XLEN{1'b0}};
      mscratch_q <= {CW_XLEN{1'b0}};
      mie_q <= {CW_XLEN{1'b0}};
      mcounteren_q <= {CW_COUNTER_W{1'b0}};
      inhibit_cy_q <= 1'b0;
      inhibit_ir_q <= 1'b0;
      pmpcfg_q <= {CW_PMP_CFG_ALL_W{1'b0}};
      for (e = 0; e < CW_PMP_ENTRIES; e = e + 1) pmpaddr_q[e] <= {CW_PMP_ADDR_W{1'b0}};
      mcycle_q <= {CW_XLEN{1'b0}};
      minstret_q <= {CW_XLEN{1'b0}};
      step_q <= {CW_STEP_W{1'b0}};
      step_plus_one_q <= {{(CW_STEP_W - 1) {1'b0}}, 1'b1};
      resv_valid_q <= 1'b0;
      resv_addr_q <= {CW_XLEN{1'b0}};
      dcsr_ebreakm_q <= 1'b0;
      dcsr_ebreaku_q <= 1'b0;
      dcsr_cause_q <= {CW_DCSR_CAUSE_W{1'b0}};
      dcsr_prv_q <= CW_PRIV_M;
      dpc_q <= {CW_XLEN{1'b0}};
      dscratch0_q <= {CW_XLEN{1'b0}};
    end else if (restore_csr) begin
      // restore port, one word a cycle while halted
      case (restore_index)
        CW_ARCH_PC: begin
          pc_q <= restore_data;
          booted_q <= 1'b1;
        end
        CW_ARCH_MODE: begin
          priv_q <= restore_data[CW_MODE_PRIV_LSB+:CW_MODE_PRIV_W];
          debug_q <= restore_data[CW_MODE_DEBUG_BIT];
          resv_valid_q <= restore_data[CW_MODE_RESV_VALID_BIT];
        end
        CW_ARCH_STEP: begin
          step_q <= restore_data;
          step_plus_one_q <= restore_data + 64'd1;
        end
        CW_ARCH_MSTATUS: begin
          mie_bit_q <= restore_data[CW_MSTATUS_MIE];
          mpie_q <= restore_data[CW_MSTATUS_MPIE];
          mpp_q <= restore_data[CW_MSTATUS_MPP_LSB+:CW_PRIV_W];
          mprv_q <= restore_data[CW_MSTATUS_MPRV];
          tw_q <= restore_data[CW_MSTATUS_TW];
        end
        CW_ARCH_MTVEC: mtvec_q <= restore_data;
        CW_ARCH_MEPC: mepc_q <= restore_data;
        CW_ARCH_MCAUSE: mcause_q <= restore_data;
        CW_ARCH_MTVAL: mtval_q <= restore_data;
        CW_ARCH_MSCRATCH: mscratch_q <= restore_data;
        CW_ARCH_MIE: mie_q <= restore_data;
        CW_ARCH_MCOUNTEREN: mcounteren_q <= restore_data[CW_COUNTER_W-1:0];
        CW_ARCH_MCOUNTINHIBIT: begin
          inhibit_cy_q <= restore_data[CW_COUNTER_CY];
          inhibit_ir_q <= restore_data[CW_COUNTER_IR];
        end
        CW_ARCH_PMPCFG0: pmpcfg_q <= restore_data;
        CW_ARCH_MCYCLE: mcycle_q <= restore_data;
        CW_ARCH_MINSTRET: minstret_q <= restore_data;
        CW_ARCH_RESV_ADDR: resv_addr_q <= restore_data;
        CW_ARCH_DCSR: begin
          dcsr_ebreakm_q <= restore_data[CW_DCSR_EBREAKM];
          dcsr_ebreaku_q <= restore_data[CW_DCSR_EBREAKU];
          dcsr_cause_q <= restore_data[CW_DCSR_CAUSE_LSB+:CW_DCSR_CAUSE_W];
          dcsr_prv_q <= restore_data[CW_DCSR_PRV_LSB+:CW_PRIV_W];
        end
        CW_ARCH_DPC: dpc_q <= restore_data;
        CW_ARCH_DSCRATCH0: dscratch0_q <= restore_data;
        default: begin
          if (restore_index >= CW_ARCH_PMPADDR0 && restore_index <= CW_ARCH_PMPADDR7) begin
            pmpaddr_q[restore_entry] <= restore_data[CW_PMP_ADDR_W-1:0];
          end
        end
      endcase
    end else begin
      // pc
      if (!booted_q) begin
        pc_q <= {{(CW_XLEN - CW_ADDR_W) {1'b0}}, cfg_boot_addr};
        booted_q <= !ctl_halt;
      end else if (ev_valid) begin
        pc_q <= ev_target;
      end

      // counters
      if (ev_valid) begin
        step_q <= step_plus_one_q;
        step_plus_one_q <= step_plus_one_q + 64'd1;
      end
      if (wr_mcycle) begin
        mcycle_q <= csr_wr_data;
      end else if (csr_cycle_load) begin
        mcycle_q <= csr_cycle_value;
      end else if (!inhibit_cy_q) begin
        mcycle_q <= mcycle_q + 64'd1;
      end
      if (wr_minstret) begin
        minstret_q <= csr_wr_data;
      end else if (ev_retire && !inhibit_ir_next) begin
        minstret_q <= minstret_q + 64'd1;
      end

      // reservation
      if (ev_lr) begin
        resv_valid_q <= 1'b1;
        resv_addr_q  <= ev_addr;
      end else if (ev_sc) begin
        resv_valid_q <= 1'b0;
      end

      // csr instructions
      if (csr_wr_en) begin
        case (csr_wr_addr)
          CW_CSR_MSTATUS: begin
            mie_bit_q <= csr_wr_data[CW_MSTATUS_MIE];
            mpie_q <= csr_wr_data[CW_MSTATUS_MPIE];
            mpp_q <= legal_priv(csr_wr_data[CW_MSTATUS_MPP_LSB+:CW_PRIV_W]);
            mprv_q <= csr_wr_data[CW_MSTATUS_MPRV];
            tw_q <= csr_wr_data[CW_MSTATUS_TW];
          end
          CW_CSR_MIE: begin
            mie_q <= {CW_XLEN{1'b0}};
            mie_q[CW_IRQ_BIT_SOFT] <= csr_wr_data[CW_IRQ_BIT_SOFT];
            mie_q[CW_IRQ_BIT_TIMER] <= csr_wr_data[CW_IRQ_BIT_TIMER];
            mie_q[CW_IRQ_BIT_EXT] <= csr_wr_data[CW_IRQ_BIT_EXT];
          end
          CW_CSR_MTVEC: mtvec_q <= {csr_wr_data[CW_XLEN-1:2], 1'b0, csr_wr_data[0]};
          CW_CSR_MCOUNTEREN: mcounteren_q <= csr_wr_data[CW_COUNTER_W-1:0];
          CW_CSR_MCOUNTINHIBIT: begin
            inhibit_cy_q <= csr_wr_data[CW_COUNTER_CY];
            inhibit_ir_q <= csr_wr_data[CW_COUNTER_IR];
          end
          CW_CSR_MSCRATCH: mscratch_q <= csr_wr_data;
          CW_CSR_MEPC: mepc_q <= {csr_wr_data[CW_XLEN-1:1], 1'b0};
          CW_CSR_MCAUSE: mcause_q <= csr_wr_data;
          CW_CSR_MTVAL: mtval_q <= csr_wr_data;
          CW_CSR_PMPCFG0: pmpcfg_q <= pmpcfg_written;
          CW_CSR_DCSR: begin
            dcsr_ebreakm_q <= csr_wr_data[CW_DCSR_EBREAKM];
            dcsr_ebreaku_q <= csr_wr_data[CW_DCSR_EBREAKU];
            dcsr_prv_q <= legal_priv(csr_wr_data[CW_DCSR_PRV_LSB+:CW_PRIV_W]);
          end
          CW_CSR_DPC: dpc_q <= {csr_wr_data[CW_XLEN-1:1], 1'b0};
          CW_CSR_DSCRATCH0: dscratch0_q <= csr_wr_data;
          default: begin
            if (wr_pmpaddr && !pmpaddr_locked[wr_pmp_entry]) begin
              pmpaddr_q[wr_pmp_entry] <= csr_wr_data[CW_PMP_ADDR_W-1:0];
            end
          end
        endcase
      end

      // trap entry and return
      if (trap_machine) begin
        mepc_q <= ev_trap_pc & PC_ALIGN_MASK;
        mcause_q <= {
          ev_trap_kind == CW_TRAP_INTERRUPT, {(CW_XLEN - CW_CAUSE_W - 1) {1'b0}}, ev_trap_cause
        };
        mtval_q <= ev_trap_tval;
        mpie_q <= mie_bit_q;
        mie_bit_q <= 1'b0;
        mpp_q <= priv_q;
        priv_q <= CW_PRIV_M;
      end else if (trap_debug_entry) begin
        dpc_q <= ev_trap_pc & PC_ALIGN_MASK;
        dcsr_cause_q <= ev_trap_cause[CW_DCSR_CAUSE_W-1:0];
        dcsr_prv_q <= priv_q;
        priv_q <= CW_PRIV_M;
        debug_q <= 1'b1;
      end else if (ev_mret) begin
        priv_q <= mpp_q;
        mie_bit_q <= mpie_q;
        mpie_q <= 1'b1;
        mpp_q <= CW_PRIV_U;
        if (mpp_q != CW_PRIV_M) mprv_q <= 1'b0;
      end else if (ev_dret) begin
        priv_q  <= dcsr_prv_q;
        debug_q <= 1'b0;
        if (dcsr_prv_q != CW_PRIV_M) mprv_q <= 1'b0;
      end
    end
  end

  // napot masks follow every pmpaddr write, the flush clears them and the restore rebuilds them
  wire restore_pmpaddr = restore_valid && restore_index >= CW_ARCH_PMPADDR0 &&
      restore_index <= CW_ARCH_PMPADDR7;
  wire write_pmpaddr = csr_wr_en && wr_pmpaddr && !pmpaddr_locked[wr_pmp_entry];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < CW_PMP_ENTRIES; e = e + 1) pmpmask_q[e] <= napot_mask({CW_PMP_ADDR_W{1'b0}});
    end else if (ctl_flush) begin
      for (e = 0; e < CW_PMP_ENTRIES; e = e + 1) pmpmask_q[e] <= napot_mask({CW_PMP_ADDR_W{1'b0}});
    end else if (restore_pmpaddr) begin
      pmpmask_q[restore_entry] <= napot_mask(restore_data[CW_PMP_ADDR_W-1:0]);
    end else if (write_pmpaddr && !restore_csr) begin
      pmpmask_q[wr_pmp_entry] <= napot_mask(csr_wr_data[CW_PMP_ADDR_W-1:0]);
    end
  end

  // outputs
  assign csr_pc = pc_q;
  assign csr_priv = priv_q;
  assign csr_debug_mode = debug_q;
  assign csr_mstatus_mie = mie_bit_q;
  assign csr_mstatus_mprv = mprv_q;
  assign csr_mstatus_mpp = mpp_q;
  assign csr_mstatus_tw = tw_q;
  assign csr_mie = mie_q;
  assign csr_mcounteren = mcounteren_q;
  assign csr_ebreakm = dcsr_ebreakm_q;
  assign csr_ebreaku = dcsr_ebreaku_q;
  assign csr_pmp_cfg = pmpcfg_q;
  assign csr_resv_valid = resv_valid_q;
  assign csr_resv_addr = resv_addr_q;
  assign csr_step = step_q;
  assign csr_step_plus_one = step_plus_one_q;
  assign csr_mepc = mepc_q;
  assign csr_dpc = dpc_q;
  assign csr_booted = booted_q;

  genvar g;
  generate
    for (g = 0; g < CW_PMP_ENTRIES; g = g + 1) begin : g_pmpaddr
      assign csr_pmp_addr[g*CW_PMP_ADDR_W+:CW_PMP_ADDR_W] = pmpaddr_q[g];
      assign csr_pmp_mask[g*CW_PMP_ADDR_W+:CW_PMP_ADDR_W] = pmpmask_q[g];
      assign csr_arch_words[(CW_ARCH_PMPADDR0-CW_ARCH_MODE+g)*CW_XLEN+:CW_XLEN] = pmpaddr_word(
          pmpaddr_q[g]
      );
    end
  endgenerate

  assign csr_arch_words[(CW_ARCH_MODE-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mode_word;
  assign csr_arch_words[(CW_ARCH_STEP-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = step_q;
  assign csr_arch_words[(CW_ARCH_MSTATUS-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mstatus_word;
  assign csr_arch_words[(CW_ARCH_MTVEC-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mtvec_q;
  assign csr_arch_words[(CW_ARCH_MEPC-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mepc_q;
  assign csr_arch_words[(CW_ARCH_MCAUSE-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mcause_q;
  assign csr_arch_words[(CW_ARCH_MTVAL-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mtval_q;
  assign csr_arch_words[(CW_ARCH_MSCRATCH-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mscratch_q;
  assign csr_arch_words[(CW_ARCH_MIE-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mie_q;
  assign csr_arch_words[(CW_ARCH_MCOUNTEREN-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mcounteren_word;
  assign csr_arch_words[(CW_ARCH_MCOUNTINHIBIT-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mcountinhibit_word;
  assign csr_arch_words[(CW_ARCH_PMPCFG0-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = pmpcfg_q;
  assign csr_arch_words[(CW_ARCH_MCYCLE-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = mcycle_q;
  assign csr_arch_words[(CW_ARCH_MINSTRET-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = minstret_q;
  assign csr_arch_words[(CW_ARCH_RESV_ADDR-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = resv_addr_q;
  assign csr_arch_words[(CW_ARCH_DCSR-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = dcsr_word;
  assign csr_arch_words[(CW_ARCH_DPC-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = dpc_q;
  assign csr_arch_words[(CW_ARCH_DSCRATCH0-CW_ARCH_MODE)*CW_XLEN+:CW_XLEN] = dscratch0_q;

endmodule
