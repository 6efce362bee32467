// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// build options
`ifdef CW_NO_SPLIT
localparam CW_HAS_SPLIT = 0;
`else
localparam CW_HAS_SPLIT = 1;
`endif
`ifdef CW_NO_ROLLBACK
localparam CW_HAS_ROLLBACK = 0;
`else
localparam CW_HAS_ROLLBACK = 1;
`endif
`ifdef CW_NO_TRIPLE
localparam CW_HAS_TRIPLE = 0;
`elsif CW_NO_ROLLBACK
localparam CW_HAS_TRIPLE = 0;
`else
localparam CW_HAS_TRIPLE = 1;
`endif
`ifdef CW_NO_PERIODIC_SELFTEST
localparam CW_HAS_PERIODIC_SELFTEST = 0;
`else
localparam CW_HAS_PERIODIC_SELFTEST = 1;
`endif

// datapath widths
localparam CW_XLEN = 64;
localparam CW_WORD_W = 32;
localparam CW_ADDR_W = 32;
localparam CW_STEP_W = 64;
localparam CW_INSN_W = 32;
localparam CW_REG_IDX_W = 5;
localparam CW_REGS = 32;
localparam CW_SIZE_W = 2;
localparam CW_STRB_W = 8;

// memory map
localparam [CW_ADDR_W-1:0] CW_ITCM_BASE = 32'h8000_0000;
localparam [CW_ADDR_W-1:0] CW_DTCM_BASE = 32'h8001_0000;
localparam [CW_ADDR_W-1:0] CW_REGS_BASE = 32'h8002_0000;
localparam CW_TCM_BYTES = 65536;
localparam CW_TCM_OFFSET_W = 16;
localparam CW_REGS_OFFSET_W = 12;

// tcm geometry
localparam CW_TCM_DATA_W = 64;
localparam CW_TCM_CHECK_W = 8;
localparam CW_TCM_CODE_W = 72;
localparam CW_TCM_BANKS = 4;
localparam CW_TCM_BANK_SEL_W = 2;
localparam CW_TCM_BANK_DEPTH = 2048;
localparam CW_TCM_ROW_W = 11;
localparam CW_TCM_WORD_ADDR_W = 13;
localparam CW_TCM_RSP_LATENCY = 2;

// amo operations on the data port
localparam CW_AMO_OP_W = 4;
localparam [CW_AMO_OP_W-1:0] CW_AMO_NONE = 4'd0;
localparam [CW_AMO_OP_W-1:0] CW_AMO_SWAP = 4'd1;
localparam [CW_AMO_OP_W-1:0] CW_AMO_ADD = 4'd2;
localparam [CW_AMO_OP_W-1:0] CW_AMO_XOR = 4'd3;
localparam [CW_AMO_OP_W-1:0] CW_AMO_AND = 4'd4;
localparam [CW_AMO_OP_W-1:0] CW_AMO_OR = 4'd5;
localparam [CW_AMO_OP_W-1:0] CW_AMO_MIN = 4'd6;
localparam [CW_AMO_OP_W-1:0] CW_AMO_MAX = 4'd7;
localparam [CW_AMO_OP_W-1:0] CW_AMO_MINU = 4'd8;
localparam [CW_AMO_OP_W-1:0] CW_AMO_MAXU = 4'd9;

// access size encoding (log2 bytes)
localparam [CW_SIZE_W-1:0] CW_SIZE_B = 2'd0;
localparam [CW_SIZE_W-1:0] CW_SIZE_H = 2'd1;
localparam [CW_SIZE_W-1:0] CW_SIZE_W32 = 2'd2;
localparam [CW_SIZE_W-1:0] CW_SIZE_D = 2'd3;

// gate record words, each with its own check byte and check flags
localparam CW_REC_WORDS = 4;
localparam CW_REC_IDX_W = 2;
localparam [CW_REC_IDX_W-1:0] CW_REC_REQ = 2'd0;
localparam [CW_REC_IDX_W-1:0] CW_REC_WDATA = 2'd1;
localparam [CW_REC_IDX_W-1:0] CW_REC_RDATA = 2'd2;
localparam [CW_REC_IDX_W-1:0] CW_REC_RSP = 2'd3;

// lockstep
localparam CW_HARTS = 2;
localparam CW_SKEW_CYCLES = 2;
localparam CW_ALARM_LATENCY = 4;
localparam CW_THIRD_DELAY_CYCLES = 4;
localparam CW_THIRD_ALARM_LATENCY = 2;

// apb
localparam CW_APB_ADDR_W = 18;
localparam CW_APB_DATA_W = 32;
localparam CW_APB_STRB_W = 4;
localparam CW_APB_PROT_W = 3;
localparam [CW_APB_ADDR_W-1:0] CW_APB_ITCM_BASE = 18'h0_0000;
localparam [CW_APB_ADDR_W-1:0] CW_APB_DTCM_BASE = 18'h1_0000;
localparam [CW_APB_ADDR_W-1:0] CW_APB_REGS_BASE = 18'h2_0000;

// axi
localparam CW_AXI_ID_W = 4;
localparam CW_AXI_DATA_W = 64;
localparam CW_AXI_LEN_W = 8;
localparam CW_AXI_SIZE_W = 3;
localparam CW_AXI_BURST_W = 2;
localparam CW_AXI_CACHE_W = 4;
localparam CW_AXI_PROT_W = 3;
localparam CW_AXI_QOS_W = 4;
localparam CW_AXI_RESP_W = 2;
localparam CW_AXI_RESP_ERR_BIT = 1;
localparam [CW_AXI_ID_W-1:0] CW_AXI_ID_CORE0 = 4'd0;
localparam [CW_AXI_ID_W-1:0] CW_AXI_ID_CORE1 = 4'd1;
localparam [CW_AXI_RESP_W-1:0] CW_AXI_RESP_OKAY = 2'b00;
localparam [CW_AXI_RESP_W-1:0] CW_AXI_RESP_EXOKAY = 2'b01;
localparam [CW_AXI_RESP_W-1:0] CW_AXI_RESP_SLVERR = 2'b10;
localparam [CW_AXI_RESP_W-1:0] CW_AXI_RESP_DECERR = 2'b11;

// verilator lint_on UNUSEDPARAM
