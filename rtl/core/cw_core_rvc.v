module cw_core_rvc (
    rvc_insn_in,
    rvc_insn_out,
    rvc_illegal
);

  `include "cw_params.vh"
  `include "cw_core_defs.vh"

  localparam HALF_W = 16;
  localparam REG_W = CW_REG_IDX_W;
  localparam IMM_I_W = 12;
  localparam IMM_U_W = 20;

  // 32-bit funct3 values
  localparam [CW_FUNCT3_W-1:0] F3_ADD = 3'b000;
  localparam [CW_FUNCT3_W-1:0] F3_SLL = 3'b001;
  localparam [CW_FUNCT3_W-1:0] F3_XOR = 3'b100;
  localparam [CW_FUNCT3_W-1:0] F3_SR = 3'b101;
  localparam [CW_FUNCT3_W-1:0] F3_OR = 3'b110;
  localparam [CW_FUNCT3_W-1:0] F3_AND = 3'b111;
  localparam [CW_FUNCT3_W-1:0] F3_WORD = 3'b010;
  localparam [CW_FUNCT3_W-1:0] F3_DOUBLE = 3'b011;
  localparam [CW_FUNCT3_W-1:0] F3_BEQ = 3'b000;
  localparam [CW_FUNCT3_W-1:0] F3_BNE = 3'b001;

  localparam [REG_W-1:0] REG_ZERO = 5'd0;
  localparam [REG_W-1:0] REG_RA = 5'd1;
  localparam [REG_W-1:0] REG_SP = 5'd2;

  localparam [1:0] QUADRANT_0 = 2'b00;
  localparam [1:0] QUADRANT_1 = 2'b01;
  localparam [1:0] QUADRANT_2 = 2'b10;

  input wire [HALF_W-1:0] rvc_insn_in;

  output wire [CW_INSN_W-1:0] rvc_insn_out;
  output wire rvc_illegal;

  // 32-bit formats
  function [CW_INSN_W-1:0] enc_r;
    input [CW_FUNCT7_W-1:0] funct7;
    input [REG_W-1:0] rs2;
    input [REG_W-1:0] rs1;
    input [CW_FUNCT3_W-1:0] funct3;
    input [REG_W-1:0] rd;
    input [CW_OPCODE_W-1:0] opcode;
    begin
      enc_r = {funct7, rs2, rs1, funct3, rd, opcode};
    end
  endfunction

  function [CW_INSN_W-1:0] enc_i;
    input [IMM_I_W-1:0] imm;
    input [REG_W-1:0] rs1;
    input [CW_FUNCT3_W-1:0] funct3;
    input [REG_W-1:0] rd;
    input [CW_OPCODE_W-1:0] opcode;
    begin
      enc_i = {imm, rs1, funct3, rd, opcode};
    end
  endfunction

  function [CW_INSN_W-1:0] enc_s;
    input [IMM_I_W-1:0] imm;
    input [REG_W-1:0] rs2;
    input [REG_W-1:0] rs1;
    input [CW_FUNCT3_W-1:0] funct3;
    begin
      enc_s = {imm[11:5], rs2, rs1, funct3, imm[4:0], CW_OPC_STORE};
    end
  endfunction

  function [CW_INSN_W-1:0] enc_b;
    input [IMM_I_W:1] imm;
    input [REG_W-1:0] rs1;
    input [CW_FUNCT3_W-1:0] funct3;
    begin
      enc_b = {imm[12], imm[10:5], REG_ZERO, rs1, funct3, imm[4:1], imm[11], CW_OPC_BRANCH};
    end
  endfunction

  function [CW_INSN_W-1:0] enc_j;
    input [IMM_U_W:1] imm;
    input [REG_W-1:0] rd;
    begin
      enc_j = {imm[20], imm[10:1], imm[11], imm[19:12], rd, CW_OPC_JAL};
    end
  endfunction

  // fields
  wire [1:0] rvc_quadrant = rvc_insn_in[1:0];
  wire [CW_FUNCT3_W-1:0] rvc_funct3 = rvc_insn_in[15:13];
  wire [REG_W-1:0] rvc_rd = rvc_insn_in[11:7];
  wire [REG_W-1:0] rvc_rs2 = rvc_insn_in[6:2];
  wire [REG_W-1:0] rvc_rd_short = {2'b01, rvc_insn_in[4:2]};
  wire [REG_W-1:0] rvc_rs1_short = {2'b01, rvc_insn_in[9:7]};
  wire [1:0] rvc_alu_sel = rvc_insn_in[11:10];
  wire [1:0] rvc_arith_sel = rvc_insn_in[6:5];
  wire rvc_bit12 = rvc_insn_in[12];

  // immediates
  wire [IMM_I_W-1:0] rvc_imm_ci = {{(IMM_I_W - 5) {rvc_insn_in[12]}}, rvc_insn_in[6:2]};
  wire [IMM_I_W-1:0] rvc_imm_shamt = {6'b000000, rvc_insn_in[12], rvc_insn_in[6:2]};
  wire [IMM_I_W-1:0] rvc_imm_addi4spn = {
    2'b00, rvc_insn_in[10:7], rvc_insn_in[12:11], rvc_insn_in[5], rvc_insn_in[6], 2'b00
  };
  wire [IMM_I_W-1:0] rvc_imm_addi16sp = {
    {3{rvc_insn_in[12]}}, rvc_insn_in[4:3], rvc_insn_in[5], rvc_insn_in[2], rvc_insn_in[6], 4'b0000
  };
  wire [IMM_U_W-1:0] rvc_imm_lui = {{(IMM_U_W - 5) {rvc_insn_in[12]}}, rvc_insn_in[6:2]};
  wire [IMM_I_W-1:0] rvc_imm_lw = {
    5'b00000, rvc_insn_in[5], rvc_insn_in[12:10], rvc_insn_in[6], 2'b00
  };
  wire [IMM_I_W-1:0] rvc_imm_ld = {4'b0000, rvc_insn_in[6:5], rvc_insn_in[12:10], 3'b000};
  wire [IMM_I_W-1:0] rvc_imm_lwsp = {
    4'b0000, rvc_insn_in[3:2], rvc_insn_in[12], rvc_insn_in[6:4], 2'b00
  };
  wire [IMM_I_W-1:0] rvc_imm_ldsp = {
    3'b000, rvc_insn_in[4:2], rvc_insn_in[12], rvc_insn_in[6:5], 3'b000
  };
  wire [IMM_I_W-1:0] rvc_imm_swsp = {4'b0000, rvc_insn_in[8:7], rvc_insn_in[12:9], 2'b00};
  wire [IMM_I_W-1:0] rvc_imm_sdsp = {3'b000, rvc_insn_in[9:7], rvc_insn_in[12:10], 3'b000};
  wire [IMM_I_W:1] rvc_imm_branch = {
    {5{rvc_insn_in[12]}}, rvc_insn_in[6:5], rvc_insn_in[2], rvc_insn_in[11:10], rvc_insn_in[4:3]
  };
  wire [IMM_U_W:1] rvc_imm_jump = {
    {10{rvc_insn_in[12]}},
    rvc_insn_in[8],
    rvc_insn_in[10:9],
    rvc_insn_in[6],
    rvc_insn_in[7],
    rvc_insn_in[2],
    rvc_insn_in[11],
    rvc_insn_in[5:3]
  };

  wire rvc_rd_zero = (rvc_rd == REG_ZERO);
  wire rvc_rs2_zero = (rvc_rs2 == REG_ZERO);
  wire rvc_ci_zero = (rvc_imm_ci == {IMM_I_W{1'b0}});

  reg [CW_INSN_W-1:0] rvc_expand;
  reg rvc_reserved;

  always @(*) begin
    rvc_expand   = {CW_INSN_W{1'b0}};
    rvc_reserved = 1'b0;
    case (rvc_quadrant)
      QUADRANT_0: begin
        case (rvc_funct3)
          3'b000: begin
            // c.addi4spn, zero immediate reserved (covers the all-zero halfword)
            rvc_expand   = enc_i(rvc_imm_addi4spn, REG_SP, F3_ADD, rvc_rd_short, CW_OPC_OP_IMM);
            rvc_reserved = (rvc_insn_in[12:5] == 8'h00);
          end
          3'b010: rvc_expand = enc_i(rvc_imm_lw, rvc_rs1_short, F3_WORD, rvc_rd_short, CW_OPC_LOAD);
          3'b011: begin
            rvc_expand = enc_i(rvc_imm_ld, rvc_rs1_short, F3_DOUBLE, rvc_rd_short, CW_OPC_LOAD);
          end
          3'b110: rvc_expand = enc_s(rvc_imm_lw, rvc_rd_short, rvc_rs1_short, F3_WORD);
          3'b111: rvc_expand = enc_s(rvc_imm_ld, rvc_rd_short, rvc_rs1_short, F3_DOUBLE);
          // c.fld, c.fsd and the reserved slot
          default: rvc_reserved = 1'b1;
        endcase
      end

      QUADRANT_1: begin
        case (rvc_funct3)
          3'b000:  rvc_expand = enc_i(rvc_imm_ci, rvc_rd, F3_ADD, rvc_rd, CW_OPC_OP_IMM);
          3'b001: begin
            rvc_expand   = enc_i(rvc_imm_ci, rvc_rd, F3_ADD, rvc_rd, CW_OPC_OP_IMM_32);
            rvc_reserved = rvc_rd_zero;
          end
          3'b010:  rvc_expand = enc_i(rvc_imm_ci, REG_ZERO, F3_ADD, rvc_rd, CW_OPC_OP_IMM);
          3'b011: begin
            if (rvc_rd == REG_SP) begin
              rvc_expand = enc_i(rvc_imm_addi16sp, REG_SP, F3_ADD, REG_SP, CW_OPC_OP_IMM);
            end else begin
              rvc_expand = {rvc_imm_lui, rvc_rd, CW_OPC_LUI};
            end
            rvc_reserved = rvc_ci_zero;
          end
          3'b100: begin
            case (rvc_alu_sel)
              2'b00: begin
                rvc_expand =
                    enc_i(rvc_imm_shamt, rvc_rs1_short, F3_SR, rvc_rs1_short, CW_OPC_OP_IMM);
              end
              2'b01: begin
                rvc_expand = enc_i(
                  rvc_imm_shamt | {CW_F7_ALT, 5'b00000},
                  rvc_rs1_short,
                  F3_SR,
                  rvc_rs1_short,
                  CW_OPC_OP_IMM
                );
              end
              2'b10: begin
                rvc_expand = enc_i(rvc_imm_ci, rvc_rs1_short, F3_AND, rvc_rs1_short, CW_OPC_OP_IMM);
              end
              default: begin
                if (!rvc_bit12) begin
                  case (rvc_arith_sel)
                    2'b00: begin
                      rvc_expand = enc_r(CW_F7_ALT, rvc_rd_short, rvc_rs1_short, F3_ADD,
                                         rvc_rs1_short, CW_OPC_OP);
                    end
                    2'b01: begin
                      rvc_expand = enc_r(CW_F7_BASE, rvc_rd_short, rvc_rs1_short, F3_XOR,
                                         rvc_rs1_short, CW_OPC_OP);
                    end
                    2'b10: begin
                      rvc_expand = enc_r(CW_F7_BASE, rvc_rd_short, rvc_rs1_short, F3_OR,
                                         rvc_rs1_short, CW_OPC_OP);
                    end
                    default: begin
                      rvc_expand = enc_r(CW_F7_BASE, rvc_rd_short, rvc_rs1_short, F3_AND,
                                         rvc_rs1_short, CW_OPC_OP);
                    end
                  endcase
                end else begin
                  case (rvc_arith_sel)
                    2'b00: begin
                      rvc_expand = enc_r(CW_F7_ALT, rvc_rd_short, rvc_rs1_short, F3_ADD,
                                         rvc_rs1_short, CW_OPC_OP_32);
                    end
                    2'b01: begin
                      rvc_expand = enc_r(CW_F7_BASE, rvc_rd_short, rvc_rs1_short, F3_ADD,
                                         rvc_rs1_short, CW_OPC_OP_32);
                    end
                    default: rvc_reserved = 1'b1;
                  endcase
                end
              end
            endcase
          end
          3'b101:  rvc_expand = enc_j(rvc_imm_jump, REG_ZERO);
          3'b110:  rvc_expand = enc_b(rvc_imm_branch, rvc_rs1_short, F3_BEQ);
          default: rvc_expand = enc_b(rvc_imm_branch, rvc_rs1_short, F3_BNE);
        endcase
      end

      QUADRANT_2: begin
        case (rvc_funct3)
          3'b000:  rvc_expand = enc_i(rvc_imm_shamt, rvc_rd, F3_SLL, rvc_rd, CW_OPC_OP_IMM);
          3'b010: begin
            rvc_expand   = enc_i(rvc_imm_lwsp, REG_SP, F3_WORD, rvc_rd, CW_OPC_LOAD);
            rvc_reserved = rvc_rd_zero;
          end
          3'b011: begin
            rvc_expand   = enc_i(rvc_imm_ldsp, REG_SP, F3_DOUBLE, rvc_rd, CW_OPC_LOAD);
            rvc_reserved = rvc_rd_zero;
          end
          3'b100: begin
            if (!rvc_bit12) begin
              if (rvc_rs2_zero) begin
                // c.jr, rs1 of zero reserved
                rvc_expand   = enc_i({IMM_I_W{1'b0}}, rvc_rd, F3_ADD, REG_ZERO, CW_OPC_JALR);
                rvc_reserved = rvc_rd_zero;
              end else begin
                rvc_expand = enc_r(CW_F7_BASE, rvc_rs2, REG_ZERO, F3_ADD, rvc_rd, CW_OPC_OP);
              end
            end else if (rvc_rs2_zero) begin
              if (rvc_rd_zero) begin
                rvc_expand = CW_INSN_EBREAK;
              end else begin
                rvc_expand = enc_i({IMM_I_W{1'b0}}, rvc_rd, F3_ADD, REG_RA, CW_OPC_JALR);
              end
            end else begin
              rvc_expand = enc_r(CW_F7_BASE, rvc_rs2, rvc_rd, F3_ADD, rvc_rd, CW_OPC_OP);
            end
          end
          3'b110:  rvc_expand = enc_s(rvc_imm_swsp, rvc_rs2, REG_SP, F3_WORD);
          3'b111:  rvc_expand = enc_s(rvc_imm_sdsp, rvc_rs2, REG_SP, F3_DOUBLE);
          // c.fldsp and c.fsdsp
          default: rvc_reserved = 1'b1;
        endcase
      end

      // a 32-bit instruction is not a compressed one
      default: rvc_reserved = 1'b1;
    endcase
  end

  assign rvc_illegal  = rvc_reserved;
  assign rvc_insn_out = rvc_reserved ? {CW_INSN_W{1'b0}} : rvc_expand;

endmodule
