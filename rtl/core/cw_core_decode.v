module cw_core_decode (
    dec_insn_raw,
    dec_compressed,
    dec_priv,
    dec_debug_mode,
    dec_mstatus_tw,
    dec_mcounteren,
    dec_ebreakm,
    dec_ebreaku,
    dec_rd,
    dec_rd_we,
    dec_rs1,
    dec_rs2,
    dec_rs1_use,
    dec_rs2_use,
    dec_funct3,
    dec_imm,
    dec_alu_op,
    dec_alu_word,
    dec_opa_pc,
    dec_opa_zero,
    dec_opb_imm,
    dec_branch,
    dec_jal,
    dec_jalr,
    dec_load,
    dec_store,
    dec_mem_size,
    dec_mem_unsigned,
    dec_amo_op,
    dec_lr,
    dec_sc,
    dec_mul,
    dec_div,
    dec_md_op,
    dec_md_word,
    dec_csr,
    dec_csr_op,
    dec_csr_imm,
    dec_csr_addr,
    dec_csr_write,
    dec_input_read,
    dec_mret,
    dec_dret,
    dec_wfi,
    dec_fencei,
    dec_exc,
    dec_exc_kind,
    dec_exc_cause,
    dec_exc_tval_insn
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"

  localparam FUNCT5_W = 5;
  localparam FUNCT6_W = 6;
  localparam [FUNCT5_W-1:0] AMO_F5_ADD = 5'b00000;
  localparam [FUNCT5_W-1:0] AMO_F5_SWAP = 5'b00001;
  localparam [FUNCT5_W-1:0] AMO_F5_LR = 5'b00010;
  localparam [FUNCT5_W-1:0] AMO_F5_SC = 5'b00011;
  localparam [FUNCT5_W-1:0] AMO_F5_XOR = 5'b00100;
  localparam [FUNCT5_W-1:0] AMO_F5_OR = 5'b01000;
  localparam [FUNCT5_W-1:0] AMO_F5_AND = 5'b01100;
  localparam [FUNCT5_W-1:0] AMO_F5_MIN = 5'b10000;
  localparam [FUNCT5_W-1:0] AMO_F5_MAX = 5'b10100;
  localparam [FUNCT5_W-1:0] AMO_F5_MINU = 5'b11000;
  localparam [FUNCT5_W-1:0] AMO_F5_MAXU = 5'b11100;

  input wire [CW_INSN_W-1:0] dec_insn_raw;
  input wire dec_compressed;
  input wire [CW_PRIV_W-1:0] dec_priv;
  input wire dec_debug_mode;
  input wire dec_mstatus_tw;
  input wire [CW_COUNTER_W-1:0] dec_mcounteren;
  input wire dec_ebreakm;
  input wire dec_ebreaku;

  output reg [CW_REG_IDX_W-1:0] dec_rd;
  output reg dec_rd_we;
  output wire [CW_REG_IDX_W-1:0] dec_rs1;
  output wire [CW_REG_IDX_W-1:0] dec_rs2;
  output reg dec_rs1_use;
  output reg dec_rs2_use;
  output wire [CW_FUNCT3_W-1:0] dec_funct3;
  output reg [CW_XLEN-1:0] dec_imm;
  output reg [CW_ALU_OP_W-1:0] dec_alu_op;
  output reg dec_alu_word;
  output reg dec_opa_pc;
  output reg dec_opa_zero;
  output reg dec_opb_imm;
  output reg dec_branch;
  output reg dec_jal;
  output reg dec_jalr;
  output reg dec_load;
  output reg dec_store;
  output reg [CW_SIZE_W-1:0] dec_mem_size;
  output reg dec_mem_unsigned;
  output reg [CW_AMO_OP_W-1:0] dec_amo_op;
  output reg dec_lr;
  output reg dec_sc;
  output reg dec_mul;
  output reg dec_div;
  output reg [CW_MD_OP_W-1:0] dec_md_op;
  output reg dec_md_word;
  output reg dec_csr;
  output reg [CW_CSR_OP_W-1:0] dec_csr_op;
  output reg dec_csr_imm;
  output wire [CW_CSR_ADDR_W-1:0] dec_csr_addr;
  output reg dec_csr_write;
  output reg dec_input_read;
  output reg dec_mret;
  output reg dec_dret;
  output reg dec_wfi;
  output reg dec_fencei;
  output reg dec_exc;
  output reg [CW_TRAP_KIND_W-1:0] dec_exc_kind;
  output reg [CW_CAUSE_W-1:0] dec_exc_cause;
  output reg dec_exc_tval_insn;

  wire [CW_INSN_W-1:0] rvc_expanded;
  wire rvc_illegal;

  cw_core_rvc u_rvc (
      .rvc_insn_in (dec_insn_raw[15:0]),
      .rvc_insn_out(rvc_expanded),
      .rvc_illegal (rvc_illegal)
  );

  wire [CW_INSN_W-1:0] insn = dec_compressed ? rvc_expanded : dec_insn_raw;

  // fields
  wire [CW_OPCODE_W-1:0] opcode = insn[6:0];
  wire [CW_FUNCT3_W-1:0] funct3 = insn[14:12];
  wire [CW_FUNCT7_W-1:0] funct7 = insn[31:25];
  wire [FUNCT5_W-1:0] funct5 = insn[31:27];
  wire [FUNCT6_W-1:0] funct6 = insn[31:26];
  wire [CW_REG_IDX_W-1:0] rd_field = insn[11:7];

  assign dec_rs1 = insn[19:15];
  assign dec_rs2 = insn[24:20];
  assign dec_csr_addr = insn[31:20];
  assign dec_funct3 = funct3;

  // immediates
  wire [CW_XLEN-1:0] imm_i = {{52{insn[31]}}, insn[31:20]};
  wire [CW_XLEN-1:0] imm_s = {{52{insn[31]}}, insn[31:25], insn[11:7]};
  wire [CW_XLEN-1:0] imm_b = {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
  wire [CW_XLEN-1:0] imm_u = {{32{insn[31]}}, insn[31:12], 12'd0};
  wire [CW_XLEN-1:0] imm_j = {{44{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};

  // csr existence and access rights
  wire [CW_CSR_ADDR_W-1:0] csr_addr = insn[31:20];
  reg csr_exists;
  reg csr_counter_ok;
  reg csr_is_input;

  always @(*) begin
    csr_exists = 1'b0;
    csr_counter_ok = 1'b1;
    csr_is_input = 1'b0;
    case (csr_addr)
      CW_CSR_MSTATUS, CW_CSR_MISA, CW_CSR_MIE, CW_CSR_MTVEC, CW_CSR_MCOUNTEREN,
      CW_CSR_MCOUNTINHIBIT, CW_CSR_MSCRATCH, CW_CSR_MEPC, CW_CSR_MCAUSE, CW_CSR_MTVAL,
      CW_CSR_MINSTRET, CW_CSR_MVENDORID, CW_CSR_MARCHID, CW_CSR_MIMPID, CW_CSR_MHARTID:
      csr_exists = 1'b1;
      CW_CSR_MIP, CW_CSR_MCYCLE: begin
        csr_exists   = 1'b1;
        csr_is_input = 1'b1;
      end
      CW_CSR_DCSR, CW_CSR_DPC, CW_CSR_DSCRATCH0: csr_exists = dec_debug_mode;
      CW_CSR_CYCLE: begin
        csr_exists = 1'b1;
        csr_is_input = 1'b1;
        csr_counter_ok = dec_mcounteren[CW_COUNTER_CY];
      end
      CW_CSR_TIME: begin
        csr_exists = 1'b1;
        csr_is_input = 1'b1;
        csr_counter_ok = dec_mcounteren[CW_COUNTER_TM];
      end
      CW_CSR_INSTRET: begin
        csr_exists = 1'b1;
        csr_counter_ok = dec_mcounteren[CW_COUNTER_IR];
      end
      default: begin
        // pmpcfg0 and the even pmpcfg2 to pmpcfg14, which read zero, since rv64 has no odd ones
        if (csr_addr[11:4] == CW_CSR_PMPCFG0[11:4]) csr_exists = !csr_addr[0];
        // pmpaddr0..63, entries from 8 up read zero
        if (csr_addr >= CW_CSR_PMPADDR0 && csr_addr <= CW_CSR_PMPADDR63) csr_exists = 1'b1;
      end
    endcase
  end

  wire csr_priv_ok = (dec_priv == CW_PRIV_M) ? 1'b1 : (csr_addr[9:8] == 2'b00) && csr_counter_ok;
  wire csr_read_only = (csr_addr[11:10] == 2'b11);

  // main decode
  reg  illegal;

  always @(*) begin
    illegal = 1'b0;
    dec_rd = rd_field;
    dec_rd_we = 1'b0;
    dec_rs1_use = 1'b0;
    dec_rs2_use = 1'b0;
    dec_imm = imm_i;
    dec_alu_op = CW_ALU_ADD;
    dec_alu_word = 1'b0;
    dec_opa_pc = 1'b0;
    dec_opa_zero = 1'b0;
    dec_opb_imm = 1'b1;
    dec_branch = 1'b0;
    dec_jal = 1'b0;
    dec_jalr = 1'b0;
    dec_load = 1'b0;
    dec_store = 1'b0;
    dec_mem_size = funct3[1:0];
    dec_mem_unsigned = funct3[2];
    dec_amo_op = CW_AMO_NONE;
    dec_lr = 1'b0;
    dec_sc = 1'b0;
    dec_mul = 1'b0;
    dec_div = 1'b0;
    dec_md_op = funct3[1:0];
    dec_md_word = 1'b0;
    dec_csr = 1'b0;
    dec_csr_op = funct3[1:0];
    dec_csr_imm = funct3[2];
    dec_csr_write = 1'b0;
    dec_input_read = 1'b0;
    dec_mret = 1'b0;
    dec_dret = 1'b0;
    dec_wfi = 1'b0;
    dec_fencei = 1'b0;
    dec_exc = 1'b0;
    dec_exc_kind = CW_TRAP_EXCEPTION;
    dec_exc_cause = CW_EXC_ILLEGAL;
    dec_exc_tval_insn = 1'b0;

    case (opcode)
      CW_OPC_LUI: begin
        dec_rd_we = 1'b1;
        dec_imm = imm_u;
        dec_opa_zero = 1'b1;
      end

      CW_OPC_AUIPC: begin
        dec_rd_we = 1'b1;
        dec_imm = imm_u;
        dec_opa_pc = 1'b1;
      end

      CW_OPC_JAL: begin
        dec_rd_we = 1'b1;
        dec_imm   = imm_j;
        dec_jal   = 1'b1;
      end

      CW_OPC_JALR: begin
        dec_rd_we = 1'b1;
        dec_rs1_use = 1'b1;
        dec_jalr = 1'b1;
        illegal = (funct3 != 3'b000);
      end

      CW_OPC_BRANCH: begin
        dec_rs1_use = 1'b1;
        dec_rs2_use = 1'b1;
        dec_imm = imm_b;
        dec_branch = 1'b1;
        illegal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end

      CW_OPC_LOAD: begin
        dec_rd_we = 1'b1;
        dec_rs1_use = 1'b1;
        dec_load = 1'b1;
        illegal = (funct3 == 3'b111);
      end

      CW_OPC_STORE: begin
        dec_rs1_use = 1'b1;
        dec_rs2_use = 1'b1;
        dec_imm = imm_s;
        dec_store = 1'b1;
        illegal = funct3[2];
      end

      CW_OPC_OP_IMM: begin
        dec_rd_we   = 1'b1;
        dec_rs1_use = 1'b1;
        case (funct3)
          3'b000: dec_alu_op = CW_ALU_ADD;
          3'b010: dec_alu_op = CW_ALU_SLT;
          3'b011: dec_alu_op = CW_ALU_SLTU;
          3'b100: dec_alu_op = CW_ALU_XOR;
          3'b110: dec_alu_op = CW_ALU_OR;
          3'b111: dec_alu_op = CW_ALU_AND;
          3'b001: begin
            dec_alu_op = CW_ALU_SLL;
            illegal = (funct6 != 6'b000000);
          end
          default: begin
            dec_alu_op = insn[30] ? CW_ALU_SRA : CW_ALU_SRL;
            illegal = (funct6 != 6'b000000) && (funct6 != 6'b010000);
          end
        endcase
      end

      CW_OPC_OP_IMM_32: begin
        dec_rd_we = 1'b1;
        dec_rs1_use = 1'b1;
        dec_alu_word = 1'b1;
        case (funct3)
          3'b000:  dec_alu_op = CW_ALU_ADD;
          3'b001: begin
            dec_alu_op = CW_ALU_SLL;
            illegal = (funct7 != CW_F7_BASE);
          end
          3'b101: begin
            dec_alu_op = insn[30] ? CW_ALU_SRA : CW_ALU_SRL;
            illegal = (funct7 != CW_F7_BASE) && (funct7 != CW_F7_ALT);
          end
          default: illegal = 1'b1;
        endcase
      end

      CW_OPC_OP, CW_OPC_OP_32: begin
        dec_rd_we = 1'b1;
        dec_rs1_use = 1'b1;
        dec_rs2_use = 1'b1;
        dec_opb_imm = 1'b0;
        dec_alu_word = (opcode == CW_OPC_OP_32);
        dec_md_word = (opcode == CW_OPC_OP_32);
        if (funct7 == CW_F7_MULDIV) begin
          dec_mul = !funct3[2];
          dec_div = funct3[2];
          // word forms exist for mul, div, divu, rem and remu only
          illegal = (opcode == CW_OPC_OP_32) && (funct3[2:0] != 3'b000) && !funct3[2];
        end else if (funct7 == CW_F7_BASE) begin
          case (funct3)
            3'b000:  dec_alu_op = CW_ALU_ADD;
            3'b001:  dec_alu_op = CW_ALU_SLL;
            3'b010:  dec_alu_op = CW_ALU_SLT;
            3'b011:  dec_alu_op = CW_ALU_SLTU;
            3'b100:  dec_alu_op = CW_ALU_XOR;
            3'b101:  dec_alu_op = CW_ALU_SRL;
            3'b110:  dec_alu_op = CW_ALU_OR;
            default: dec_alu_op = CW_ALU_AND;
          endcase
          illegal = (opcode == CW_OPC_OP_32) && (funct3 != 3'b000) && (funct3 != 3'b001) &&
              (funct3 != 3'b101);
        end else if (funct7 == CW_F7_ALT) begin
          dec_alu_op = (funct3 == 3'b000) ? CW_ALU_SUB : CW_ALU_SRA;
          illegal = (funct3 != 3'b000) && (funct3 != 3'b101);
        end else begin
          illegal = 1'b1;
        end
      end

      CW_OPC_MISC_MEM: begin
        dec_fencei = (funct3 == 3'b001);
        illegal = (funct3 != 3'b000) && (funct3 != 3'b001);
      end

      CW_OPC_AMO: begin
        dec_rd_we = 1'b1;
        dec_rs1_use = 1'b1;
        dec_rs2_use = 1'b1;
        dec_imm = {CW_XLEN{1'b0}};
        dec_mem_unsigned = 1'b0;
        illegal = (funct3 != 3'b010) && (funct3 != 3'b011);
        case (funct5)
          AMO_F5_LR: begin
            dec_lr = 1'b1;
            dec_rs2_use = 1'b0;
            if (dec_rs2 != 5'd0) illegal = 1'b1;
          end
          AMO_F5_SC: dec_sc = 1'b1;
          AMO_F5_SWAP: dec_amo_op = CW_AMO_SWAP;
          AMO_F5_ADD: dec_amo_op = CW_AMO_ADD;
          AMO_F5_XOR: dec_amo_op = CW_AMO_XOR;
          AMO_F5_AND: dec_amo_op = CW_AMO_AND;
          AMO_F5_OR: dec_amo_op = CW_AMO_OR;
          AMO_F5_MIN: dec_amo_op = CW_AMO_MIN;
          AMO_F5_MAX: dec_amo_op = CW_AMO_MAX;
          AMO_F5_MINU: dec_amo_op = CW_AMO_MINU;
          AMO_F5_MAXU: dec_amo_op = CW_AMO_MAXU;
          default: illegal = 1'b1;
        endcase
      end

      CW_OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          if (insn == CW_INSN_ECALL) begin
            dec_exc = 1'b1;
            dec_exc_cause = (dec_priv == CW_PRIV_M) ? CW_EXC_ECALL_M : CW_EXC_ECALL_U;
          end else if (insn == CW_INSN_EBREAK) begin
            dec_exc = 1'b1;
            dec_exc_cause = CW_EXC_BREAKPOINT;
            if (dec_debug_mode || (dec_priv == CW_PRIV_M && dec_ebreakm) ||
                (dec_priv == CW_PRIV_U && dec_ebreaku)) begin
              dec_exc_kind  = CW_TRAP_DEBUG;
              dec_exc_cause = CW_DEBUG_CAUSE_EBREAK;
            end
          end else if (insn == CW_INSN_MRET) begin
            dec_mret = 1'b1;
            illegal  = (dec_priv != CW_PRIV_M);
          end else if (insn == CW_INSN_DRET) begin
            dec_dret = 1'b1;
            illegal  = !dec_debug_mode;
          end else if (insn == CW_INSN_WFI) begin
            dec_wfi = 1'b1;
            illegal = (dec_priv != CW_PRIV_M) && dec_mstatus_tw;
          end else begin
            illegal = 1'b1;
          end
        end else if (funct3 == 3'b100) begin
          illegal = 1'b1;
        end else begin
          dec_csr = 1'b1;
          dec_rs1_use = !funct3[2];
          dec_rd_we = 1'b1;
          dec_csr_write = (funct3[1:0] == CW_CSR_OP_RW) || (dec_rs1 != 5'd0);
          dec_input_read = csr_is_input && ((funct3[1:0] != CW_CSR_OP_RW) || (rd_field != 5'd0));
          illegal = !csr_exists || !csr_priv_ok || (dec_csr_write && csr_read_only);
        end
      end

      default: illegal = 1'b1;
    endcase

    if (dec_compressed && rvc_illegal) illegal = 1'b1;

    if (illegal) begin
      dec_exc = 1'b1;
      dec_exc_kind = CW_TRAP_EXCEPTION;
      dec_exc_cause = CW_EXC_ILLEGAL;
      dec_exc_tval_insn = 1'b1;
    end

    // a trapping instruction has no other effect
    if (dec_exc) begin
      dec_rd_we = 1'b0;
      dec_branch = 1'b0;
      dec_jal = 1'b0;
      dec_jalr = 1'b0;
      dec_load = 1'b0;
      dec_store = 1'b0;
      dec_amo_op = CW_AMO_NONE;
      dec_lr = 1'b0;
      dec_sc = 1'b0;
      dec_mul = 1'b0;
      dec_div = 1'b0;
      dec_csr = 1'b0;
      dec_csr_write = 1'b0;
      dec_input_read = 1'b0;
      dec_mret = 1'b0;
      dec_dret = 1'b0;
      dec_wfi = 1'b0;
      dec_fencei = 1'b0;
    end
  end

endmodule
