// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// log sizes and marks, defaults of the recovery unit parameters
localparam CW_UNDO_DEPTH = 256;
localparam CW_UNDO_HIGH = 254;
localparam CW_REPLAY_DEPTH = 64;
localparam CW_REPLAY_HIGH = 62;

// log positions count appended entries modulo twice the depth
localparam CW_UNDO_POS_W = 9;
localparam CW_REPLAY_POS_W = 7;

// undo entry: dtcm word address and old data
localparam CW_UNDO_ENTRY_W = CW_TCM_WORD_ADDR_W + CW_TCM_DATA_W;

// replay entry kinds
localparam CW_RLOG_KIND_W = 2;
localparam [CW_RLOG_KIND_W-1:0] CW_RLOG_IRQ = 2'd0;
localparam [CW_RLOG_KIND_W-1:0] CW_RLOG_DEBUG = 2'd1;
localparam [CW_RLOG_KIND_W-1:0] CW_RLOG_READ = 2'd2;

// interval bounds of CKPT_INTERVAL
localparam CW_CKPT_INTERVAL_MIN = 256;
localparam CW_CKPT_INTERVAL_MAX = 4096;

// checkpoint serial number, also the gate record tag
localparam CW_CKPT_TAG_W = 8;

// freeze and rollback cycle limits
localparam CW_CKPT_FREEZE_MAX = 8;
localparam CW_RB_LIMIT = 400;
localparam CW_RB_COUNT_W = 10;

// restore words travel as secded codewords and are decoded once per core
localparam CW_RESTORE_CODE_W = CW_TCM_CODE_W;
// verilator lint_on UNUSEDPARAM
