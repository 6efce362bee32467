// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// register offsets within the 4 KiB register space
localparam CW_REG_OFFSET_W = 12;
localparam CW_REG_DATA_W = 32;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_ID = 12'h000;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_BUILD = 12'h004;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_LOCK = 12'h008;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_CTRL = 12'h00C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_STATUS = 12'h010;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_MODE = 12'h014;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_BOOT_ADDR = 12'h018;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_BOOT_ADDR1 = 12'h01C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_DEBUG_ADDR = 12'h020;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_CKPT_INTERVAL = 12'h024;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_BUS_TIMEOUT = 12'h028;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_SCRUB_INTERVAL = 12'h02C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_WDG_CTRL = 12'h030;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_WDG_MIN = 12'h034;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_WDG_MAX = 12'h038;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_WDG_KICK = 12'h03C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_REACT_TIMEOUT = 12'h040;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_ERRPIN_PERIOD = 12'h044;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FAULT_IRQ_EN = 12'h048;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FAULT_STATUS = 12'h04C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FAULT_ACK = 12'h050;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FAULT_FIRST = 12'h054;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_ALARM_COUNT = 12'h058;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_ROLLBACK_COUNT = 12'h05C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_CORR_COUNT = 12'h060;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_ECC_ADDR = 12'h064;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_BUS_ERR_ADDR = 12'h068;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_CKPT_COUNT = 12'h06C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_CKPT_HOLD = 12'h070;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_RUN_CYCLES = 12'h074;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_LAST_RECOVERY = 12'h078;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_SELFTEST_STATUS = 12'h07C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_SELFTEST_PERIOD = 12'h080;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_ECC_INJECT = 12'h084;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_SAFE_REQ = 12'h088;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FORWARD_STATUS = 12'h08C;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FORWARD_COUNT_MAIN = 12'h090;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FORWARD_COUNT_CHECK = 12'h094;
localparam [CW_REG_OFFSET_W-1:0] CW_REG_FORWARD_COUNT_THIRD = 12'h098;

// reset values
localparam [31:0] CW_ID_VALUE = 32'h4357_0100;
localparam [31:0] CW_BOOT_ADDR_RESET = 32'h8000_0000;
localparam [31:0] CW_BOOT_ADDR1_RESET = 32'h8000_8000;
localparam [31:0] CW_DEBUG_ADDR_RESET = 32'h8000_0800;
localparam [31:0] CW_CKPT_INTERVAL_RESET = 32'd1024;
localparam [31:0] CW_BUS_TIMEOUT_RESET = 32'd4096;
localparam [31:0] CW_BUS_TIMEOUT_MIN = 32'd16;
localparam [31:0] CW_SCRUB_INTERVAL_RESET = 32'd1024;
localparam [31:0] CW_WDG_MIN_RESET = 32'd0;
localparam [31:0] CW_WDG_MAX_RESET = 32'h00FF_FFFF;
localparam [31:0] CW_REACT_TIMEOUT_RESET = 32'h0001_0000;
localparam [31:0] CW_ERRPIN_PERIOD_RESET = 32'd1024;
localparam [31:0] CW_SELFTEST_PERIOD_RESET = 32'h0001_0000;

// keys
localparam [31:0] CW_LOCK_KEY1 = 32'h4C4F_434B;
localparam [31:0] CW_LOCK_KEY2 = 32'hB3B0_BCB4;
localparam [31:0] CW_WDG_KICK_KEY = 32'h4B49_434B;
localparam [31:0] CW_SAFE_REQ_KEY = 32'h5341_4645;

// CTRL fields
localparam CW_CTRL_RUN = 0;
localparam CW_CTRL_SCRUB_EN = 1;

// STATUS fields
localparam CW_STATUS_INIT_DONE = 0;
localparam CW_STATUS_RUN = 1;
localparam CW_STATUS_SPLIT = 2;
localparam CW_STATUS_ROLLBACK = 3;
localparam CW_STATUS_REPLAY = 4;
localparam CW_STATUS_SAFE_STATE = 5;
localparam CW_STATUS_SELFTEST_BUSY = 6;
localparam CW_STATUS_LOCKED = 7;
localparam CW_STATUS_TRIPLE = 8;
localparam CW_STATUS_FORWARD = 9;

// MODE fields
localparam CW_MODE_W = 2;
localparam CW_MODE_SPLIT = 0;
localparam CW_MODE_TRIPLE = 1;

// BUILD fields
localparam CW_BUILD_SPLIT = 0;
localparam CW_BUILD_ROLLBACK = 1;
localparam CW_BUILD_PERIODIC_SELFTEST = 2;
localparam CW_BUILD_TRIPLE = 3;

// FAULT_IRQ_EN fields
localparam CW_IRQ_EN_W = 2;
localparam CW_IRQ_EN_CORRECTED = 0;
localparam CW_IRQ_EN_RECOVERED = 1;

// SELFTEST_STATUS fields
localparam CW_SELFTEST_BOOT_DONE = 0;
localparam CW_SELFTEST_FAIL = 1;
localparam CW_SELFTEST_BUSY = 2;
localparam CW_SELFTEST_PERIODIC = 3;
localparam CW_SELFTEST_FAIL_LANE_LSB = 4;
localparam CW_SELFTEST_FAIL_SIDE = 7;
localparam CW_SELFTEST_NEXT_LANE_LSB = 8;
localparam CW_SELFTEST_NEXT_SIDE = 11;
localparam CW_SELFTEST_FAIL_SET_LSB = 12;
localparam CW_SELFTEST_NEXT_SET_LSB = 14;
localparam CW_SELFTEST_PASS_LSB = 16;

// compare sets of a comparator, as in SELFTEST_STATUS
localparam CW_CMP_SET_W = 2;
localparam [CW_CMP_SET_W-1:0] CW_CMP_SET_MAIN_CHECK = 2'd0;
localparam [CW_CMP_SET_W-1:0] CW_CMP_SET_THIRD_CHECK = 2'd1;
localparam [CW_CMP_SET_W-1:0] CW_CMP_SET_THIRD_MAIN = 2'd2;

// FORWARD_STATUS fields and codes
localparam CW_FORWARD_MINORITY_LSB = 0;
localparam CW_FORWARD_MINORITY_W = 2;
localparam CW_FORWARD_FALLBACK_LSB = 4;
localparam CW_FORWARD_FALLBACK_W = 3;
localparam [CW_FORWARD_MINORITY_W-1:0] CW_MINORITY_MAIN = 2'd0;
localparam [CW_FORWARD_MINORITY_W-1:0] CW_MINORITY_CHECK = 2'd1;
localparam [CW_FORWARD_MINORITY_W-1:0] CW_MINORITY_THIRD = 2'd2;
localparam [CW_FORWARD_MINORITY_W-1:0] CW_MINORITY_NONE = 2'd3;
localparam [CW_FORWARD_FALLBACK_W-1:0] CW_FALLBACK_NONE = 3'd0;
localparam [CW_FORWARD_FALLBACK_W-1:0] CW_FALLBACK_NO_MAJORITY = 3'd1;
localparam [CW_FORWARD_FALLBACK_W-1:0] CW_FALLBACK_BOTH_ALARMS = 3'd2;
localparam [CW_FORWARD_FALLBACK_W-1:0] CW_FALLBACK_LANES_SPLIT = 3'd3;
localparam [CW_FORWARD_FALLBACK_W-1:0] CW_FALLBACK_SIGNATURE = 3'd4;
localparam [CW_FORWARD_FALLBACK_W-1:0] CW_FALLBACK_MAIN_WRITE = 3'd5;
localparam [CW_REG_DATA_W-1:0] CW_FORWARD_STATUS_RESET = 32'h0000_0003;

// ECC_INJECT fields, applied to the next TCM window write
localparam CW_INJECT_W = 2;
localparam CW_INJECT_SINGLE = 0;
localparam CW_INJECT_DOUBLE = 1;
// verilator lint_on UNUSEDPARAM
