// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// fault sources, bit positions in FAULT_STATUS
localparam CW_FAULT_SRC_W = 21;
localparam CW_FAULT_TCM_CORR = 0;
localparam CW_FAULT_LOG_CORR = 1;
localparam CW_FAULT_ALARM = 2;
localparam CW_FAULT_RECOVERED = 3;
localparam CW_FAULT_ESCALATED = 4;
localparam CW_FAULT_CMP_PAIR = 5;
localparam CW_FAULT_SELFTEST = 6;
localparam CW_FAULT_TCM_UNCORR = 7;
localparam CW_FAULT_LOG_UNCORR = 8;
localparam CW_FAULT_WATCHDOG = 9;
localparam CW_FAULT_REACTION = 10;
localparam CW_FAULT_BUS_TIMEOUT = 11;
localparam CW_FAULT_BUS_ERROR = 12;
localparam CW_FAULT_RB_INTERRUPTED = 13;
localparam CW_FAULT_ALARM_FATAL = 14;
localparam CW_FAULT_SAFE_REQ = 15;
localparam CW_FAULT_RB_WINDOW = 16;
localparam CW_FAULT_RB_LIMIT = 17;
localparam CW_FAULT_RB_MISMATCH = 18;
localparam CW_FAULT_ALARM_THIRD = 19;
localparam CW_FAULT_FORWARD = 20;

// fault classes
localparam CW_FAULT_CLASS_W = 2;
localparam [CW_FAULT_CLASS_W-1:0] CW_CLASS_NONE = 2'd0;
localparam [CW_FAULT_CLASS_W-1:0] CW_CLASS_CORRECTED = 2'd1;
localparam [CW_FAULT_CLASS_W-1:0] CW_CLASS_RECOVERED = 2'd2;
localparam [CW_FAULT_CLASS_W-1:0] CW_CLASS_FATAL = 2'd3;

// class of each source, one two-bit field per source
localparam [2*CW_FAULT_SRC_W-1:0] CW_FAULT_CLASS_MAP = {
  CW_CLASS_RECOVERED,  // forward recovery
  CW_CLASS_NONE,  // third-core alarm detected
  CW_CLASS_FATAL,  // replay or gate record mismatch
  CW_CLASS_FATAL,  // rollback cycle limit
  CW_CLASS_FATAL,  // alarm inside the recovery window
  CW_CLASS_FATAL,  // safe state requested by software
  CW_CLASS_FATAL,  // alarm without rollback path
  CW_CLASS_FATAL,  // rollback interrupted by reset
  CW_CLASS_CORRECTED,  // bus error response
  CW_CLASS_CORRECTED,  // bus timeout
  CW_CLASS_FATAL,  // reaction timer
  CW_CLASS_FATAL,  // watchdog
  CW_CLASS_FATAL,  // log uncorrectable
  CW_CLASS_FATAL,  // tcm uncorrectable
  CW_CLASS_FATAL,  // self-test lane dead
  CW_CLASS_FATAL,  // comparator pair invalid
  CW_CLASS_FATAL,  // escalation
  CW_CLASS_RECOVERED,  // recovered
  CW_CLASS_NONE,  // alarm detected
  CW_CLASS_CORRECTED,  // log corrected
  CW_CLASS_CORRECTED  // tcm corrected
};
// verilator lint_on UNUSEDPARAM
