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

// branch conditions (funct3)
localparam CW_FUNCT3_W = 3;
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
// verilator lint_on UNUSEDPARAM
