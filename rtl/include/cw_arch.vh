// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// architectural word index used by the state tap and the restore port
localparam CW_ARCH_IDX_W = 6;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_PC = 6'd0;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_GPR_FIRST = 6'd1;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_GPR_LAST = 6'd31;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MODE = 6'd32;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_STEP = 6'd33;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MSTATUS = 6'd34;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MTVEC = 6'd35;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MEPC = 6'd36;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MCAUSE = 6'd37;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MTVAL = 6'd38;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MSCRATCH = 6'd39;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MIE = 6'd40;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MCOUNTEREN = 6'd41;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MCOUNTINHIBIT = 6'd42;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_PMPCFG0 = 6'd43;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_PMPADDR0 = 6'd44;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_PMPADDR7 = 6'd51;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MCYCLE = 6'd52;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_MINSTRET = 6'd53;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_RESV_ADDR = 6'd54;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_DCSR = 6'd55;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_DPC = 6'd56;
localparam [CW_ARCH_IDX_W-1:0] CW_ARCH_DSCRATCH0 = 6'd57;
localparam CW_ARCH_WORDS = 58;

// mode word fields (CW_ARCH_MODE)
localparam CW_MODE_PRIV_LSB = 0;
localparam CW_MODE_PRIV_W = 2;
localparam CW_MODE_DEBUG_BIT = 2;
localparam CW_MODE_RESV_VALID_BIT = 3;

// state tap: word 0 is the pc, word k (k >= 1) is arch index 31 + k
localparam CW_TAP_WORDS = 27;
localparam CW_TAP_W = CW_TAP_WORDS * 64;

// privilege levels
localparam CW_PRIV_W = 2;
localparam [CW_PRIV_W-1:0] CW_PRIV_U = 2'b00;
localparam [CW_PRIV_W-1:0] CW_PRIV_M = 2'b11;

// retire port trap kinds
localparam CW_TRAP_KIND_W = 2;
localparam [CW_TRAP_KIND_W-1:0] CW_TRAP_NONE = 2'd0;
localparam [CW_TRAP_KIND_W-1:0] CW_TRAP_EXCEPTION = 2'd1;
localparam [CW_TRAP_KIND_W-1:0] CW_TRAP_INTERRUPT = 2'd2;
localparam [CW_TRAP_KIND_W-1:0] CW_TRAP_DEBUG = 2'd3;
localparam CW_CAUSE_W = 4;

// exception causes
localparam [CW_CAUSE_W-1:0] CW_EXC_INSN_MISALIGNED = 4'd0;
localparam [CW_CAUSE_W-1:0] CW_EXC_INSN_ACCESS = 4'd1;
localparam [CW_CAUSE_W-1:0] CW_EXC_ILLEGAL = 4'd2;
localparam [CW_CAUSE_W-1:0] CW_EXC_BREAKPOINT = 4'd3;
localparam [CW_CAUSE_W-1:0] CW_EXC_LOAD_MISALIGNED = 4'd4;
localparam [CW_CAUSE_W-1:0] CW_EXC_LOAD_ACCESS = 4'd5;
localparam [CW_CAUSE_W-1:0] CW_EXC_STORE_MISALIGNED = 4'd6;
localparam [CW_CAUSE_W-1:0] CW_EXC_STORE_ACCESS = 4'd7;
localparam [CW_CAUSE_W-1:0] CW_EXC_ECALL_U = 4'd8;
localparam [CW_CAUSE_W-1:0] CW_EXC_ECALL_M = 4'd11;

// interrupt causes
localparam [CW_CAUSE_W-1:0] CW_IRQ_SOFT_M = 4'd3;
localparam [CW_CAUSE_W-1:0] CW_IRQ_TIMER_M = 4'd7;
localparam [CW_CAUSE_W-1:0] CW_IRQ_EXT_M = 4'd11;

// debug entry causes (dcsr.cause)
localparam [CW_CAUSE_W-1:0] CW_DEBUG_CAUSE_EBREAK = 4'd1;
localparam [CW_CAUSE_W-1:0] CW_DEBUG_CAUSE_HALTREQ = 4'd3;

// csr addresses
localparam [11:0] CW_CSR_MSTATUS = 12'h300;
localparam [11:0] CW_CSR_MISA = 12'h301;
localparam [11:0] CW_CSR_MIE = 12'h304;
localparam [11:0] CW_CSR_MTVEC = 12'h305;
localparam [11:0] CW_CSR_MCOUNTEREN = 12'h306;
localparam [11:0] CW_CSR_MCOUNTINHIBIT = 12'h320;
localparam [11:0] CW_CSR_MSCRATCH = 12'h340;
localparam [11:0] CW_CSR_MEPC = 12'h341;
localparam [11:0] CW_CSR_MCAUSE = 12'h342;
localparam [11:0] CW_CSR_MTVAL = 12'h343;
localparam [11:0] CW_CSR_MIP = 12'h344;
localparam [11:0] CW_CSR_PMPCFG0 = 12'h3A0;
localparam [11:0] CW_CSR_PMPADDR0 = 12'h3B0;
localparam [11:0] CW_CSR_PMPADDR63 = 12'h3EF;
localparam [11:0] CW_CSR_MCYCLE = 12'hB00;
localparam [11:0] CW_CSR_MINSTRET = 12'hB02;
localparam [11:0] CW_CSR_CYCLE = 12'hC00;
localparam [11:0] CW_CSR_TIME = 12'hC01;
localparam [11:0] CW_CSR_INSTRET = 12'hC02;
localparam [11:0] CW_CSR_MVENDORID = 12'hF11;
localparam [11:0] CW_CSR_MARCHID = 12'hF12;
localparam [11:0] CW_CSR_MIMPID = 12'hF13;
localparam [11:0] CW_CSR_MHARTID = 12'hF14;
localparam [11:0] CW_CSR_DCSR = 12'h7B0;
localparam [11:0] CW_CSR_DPC = 12'h7B1;
localparam [11:0] CW_CSR_DSCRATCH0 = 12'h7B2;

// pmp
localparam CW_PMP_ENTRIES = 8;
localparam CW_PMP_IDX_W = 3;
localparam CW_PMP_ADDR_W = 54;
localparam CW_PMP_A_W = 2;
localparam [CW_PMP_A_W-1:0] CW_PMP_A_OFF = 2'd0;
localparam [CW_PMP_A_W-1:0] CW_PMP_A_TOR = 2'd1;
localparam [CW_PMP_A_W-1:0] CW_PMP_A_NA4 = 2'd2;
localparam [CW_PMP_A_W-1:0] CW_PMP_A_NAPOT = 2'd3;

// replay event kinds presented to the core
localparam CW_REPLAY_KIND_W = 2;
localparam [CW_REPLAY_KIND_W-1:0] CW_REPLAY_IRQ = 2'd0;
localparam [CW_REPLAY_KIND_W-1:0] CW_REPLAY_DEBUG = 2'd1;
// verilator lint_on UNUSEDPARAM
