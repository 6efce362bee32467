// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// alu operations
localparam CW_ALU_OP_W = 4;
localparam [CW_ALU_OP_W-1:0] CW_ALU_ADD = 4'd0;
localparam [CW_ALU_OP_W-1:0] CW_ALU_SUB = 4'd1;
localparam [CW_ALU_OP_W-1:0] CW_ALU_SLL = 4'd2;
localparam [CW_ALU_OP_W-1:0] CW_ALU_SLT = 4'd3;
localparam [CW_ALU_OP_W-1:0] CW_ALU_SLTU = 4'd4;
localparam [CW_ALU_OP_W-1:0] CW_ALU_XOR = 4'd5;
localparam [CW_ALU_OP_W-1:0] CW_ALU_SRL = 4'd6;
localparam [CW_ALU_OP_W-1:0] CW_ALU_SRA = 4'd7;
localparam [CW_ALU_OP_W-1:0] CW_ALU_OR = 4'd8;
localparam [CW_ALU_OP_W-1:0] CW_ALU_AND = 4'd9;

// instruction encoding
localparam CW_OPCODE_W = 7;
localparam CW_FUNCT3_W = 3;
localparam CW_FUNCT7_W = 7;
localparam [CW_OPCODE_W-1:0] CW_OPC_LOAD = 7'b0000011;
localparam [CW_OPCODE_W-1:0] CW_OPC_MISC_MEM = 7'b0001111;
localparam [CW_OPCODE_W-1:0] CW_OPC_OP_IMM = 7'b0010011;
localparam [CW_OPCODE_W-1:0] CW_OPC_AUIPC = 7'b0010111;
localparam [CW_OPCODE_W-1:0] CW_OPC_OP_IMM_32 = 7'b0011011;
localparam [CW_OPCODE_W-1:0] CW_OPC_STORE = 7'b0100011;
localparam [CW_OPCODE_W-1:0] CW_OPC_AMO = 7'b0101111;
localparam [CW_OPCODE_W-1:0] CW_OPC_OP = 7'b0110011;
localparam [CW_OPCODE_W-1:0] CW_OPC_LUI = 7'b0110111;
localparam [CW_OPCODE_W-1:0] CW_OPC_OP_32 = 7'b0111011;
localparam [CW_OPCODE_W-1:0] CW_OPC_BRANCH = 7'b1100011;
localparam [CW_OPCODE_W-1:0] CW_OPC_JALR = 7'b1100111;
localparam [CW_OPCODE_W-1:0] CW_OPC_JAL = 7'b1101111;
localparam [CW_OPCODE_W-1:0] CW_OPC_SYSTEM = 7'b1110011;
localparam [CW_FUNCT7_W-1:0] CW_F7_BASE = 7'b0000000;
localparam [CW_FUNCT7_W-1:0] CW_F7_ALT = 7'b0100000;
localparam [CW_FUNCT7_W-1:0] CW_F7_MULDIV = 7'b0000001;
localparam [CW_INSN_W-1:0] CW_INSN_ECALL = 32'h0000_0073;
localparam [CW_INSN_W-1:0] CW_INSN_EBREAK = 32'h0010_0073;
localparam [CW_INSN_W-1:0] CW_INSN_MRET = 32'h3020_0073;
localparam [CW_INSN_W-1:0] CW_INSN_DRET = 32'h7B20_0073;
localparam [CW_INSN_W-1:0] CW_INSN_WFI = 32'h1050_0073;

// branch conditions (funct3)
localparam CW_BR_W = 3;
localparam [CW_BR_W-1:0] CW_BR_EQ = 3'b000;
localparam [CW_BR_W-1:0] CW_BR_NE = 3'b001;
localparam [CW_BR_W-1:0] CW_BR_LT = 3'b100;
localparam [CW_BR_W-1:0] CW_BR_GE = 3'b101;
localparam [CW_BR_W-1:0] CW_BR_LTU = 3'b110;
localparam [CW_BR_W-1:0] CW_BR_GEU = 3'b111;

// csr operations
localparam CW_CSR_OP_W = 2;
localparam [CW_CSR_OP_W-1:0] CW_CSR_OP_RW = 2'd1;
localparam [CW_CSR_OP_W-1:0] CW_CSR_OP_RS = 2'd2;
localparam [CW_CSR_OP_W-1:0] CW_CSR_OP_RC = 2'd3;
localparam CW_CSR_ADDR_W = 12;

// multiply and divide operation codes of the leaf units
localparam CW_MD_OP_W = 2;

// mstatus fields
localparam CW_MSTATUS_MIE = 3;
localparam CW_MSTATUS_MPIE = 7;
localparam CW_MSTATUS_MPP_LSB = 11;
localparam CW_MSTATUS_MPRV = 17;
localparam CW_MSTATUS_TW = 21;
localparam CW_MSTATUS_UXL_LSB = 32;
localparam [1:0] CW_MSTATUS_UXL_64 = 2'd2;

// interrupt bit positions in mip and mie
localparam CW_IRQ_BIT_SOFT = 3;
localparam CW_IRQ_BIT_TIMER = 7;
localparam CW_IRQ_BIT_EXT = 11;

// dcsr fields
localparam CW_DCSR_PRV_LSB = 0;
localparam CW_DCSR_CAUSE_LSB = 6;
localparam CW_DCSR_CAUSE_W = 3;
localparam CW_DCSR_EBREAKU = 12;
localparam CW_DCSR_EBREAKM = 15;
localparam CW_DCSR_XDEBUGVER_LSB = 28;
localparam [3:0] CW_DCSR_XDEBUGVER = 4'd4;

// misa: rv64 with a, c, i, m and u
localparam [63:0] CW_MISA_VALUE = 64'h8000_0000_0010_1105;

// counter enable and inhibit bits
localparam CW_COUNTER_CY = 0;
localparam CW_COUNTER_TM = 1;
localparam CW_COUNTER_IR = 2;
localparam CW_COUNTER_W = 3;

// pmp csr geometry
localparam CW_PMP_CFG_W = 8;
localparam CW_PMP_CFG_ALL_W = 64;

// pmpcfg fields, the address mode at CW_PMP_A_LSB
localparam CW_PMP_R_BIT = 0;
localparam CW_PMP_W_BIT = 1;
localparam CW_PMP_X_BIT = 2;
localparam CW_PMP_A_LSB = 3;
localparam CW_PMP_L_BIT = 7;
// verilator lint_on UNUSEDPARAM
