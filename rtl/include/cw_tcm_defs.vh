// every module that includes this file gets all of its constants, and most use only some
// verilator lint_off UNUSEDPARAM
// error report sources, one bit each in err_corr and err_uncorr
localparam CW_TCM_SRCS = 5;
localparam CW_TCM_SRC_FETCH = 0;
localparam CW_TCM_SRC_DATA = 1;
localparam CW_TCM_SRC_MERGE = 2;
localparam CW_TCM_SRC_WINDOW = 3;
localparam CW_TCM_SRC_SCRUB = 4;

// bank access kinds, one select bit each per bank
localparam CW_TCM_ACCS = 7;
localparam CW_TCM_ACC_INIT = 0;
localparam CW_TCM_ACC_UNWIND = 1;
localparam CW_TCM_ACC_MERGE = 2;
localparam CW_TCM_ACC_DATA = 3;
localparam CW_TCM_ACC_FETCH = 4;
localparam CW_TCM_ACC_WINDOW = 5;
localparam CW_TCM_ACC_SCRUB = 6;

// window port
localparam CW_TCM_WIN_ADDR_W = 14;
localparam CW_TCM_WIN_DATA_W = 32;
localparam CW_TCM_WIN_STRB_W = 4;
localparam CW_TCM_INJECT_W = 2;

// scrubber
localparam CW_TCM_SCRUB_CNT_W = 32;

// refused cycles after which a window or scrub request outranks the core
localparam CW_TCM_WAIT_W = 4;
localparam [CW_TCM_WAIT_W-1:0] CW_TCM_WAIT_LIMIT = 4'd15;

// address folded into the check bits: tcm select above the word address
localparam CW_TCM_FOLD_W = CW_TCM_WORD_ADDR_W + 1;

// secded code matrix
localparam CW_SECDED_WEIGHT3_COLS = 56;
localparam CW_SECDED_PATTERNS = 256;
localparam CW_SECDED_MASK_W = 18;

// every module that includes this file declares the functions below, and the linter
// inlines small modules and then reports the copies of a child as hiding those of its parent
/* verilator lint_off VARHIDDEN */
function integer cw_secded_weight;
  input integer value;
  integer bit_index;
  begin
    cw_secded_weight = 0;
    for (bit_index = 0; bit_index < CW_TCM_CHECK_W; bit_index = bit_index + 1) begin
      cw_secded_weight = cw_secded_weight + ((value >> bit_index) & 1);
    end
  end
endfunction

// data columns: the 56 weight-3 patterns in ascending order, then the eight
// rotations of 8'h1f, which leaves every check bit covering 26 data bits
function [CW_TCM_DATA_W-1:0] cw_secded_data_row;
  input integer row;
  integer value;
  integer index;
  reg [CW_TCM_CHECK_W-1:0] pattern;
  begin
    cw_secded_data_row = {CW_TCM_DATA_W{1'b0}};
    index = 0;
    for (value = 0; value < CW_SECDED_PATTERNS; value = value + 1) begin
      if (cw_secded_weight(value) == 3) begin
        cw_secded_data_row[index] = ((value >> row) & 1) != 0;
        index = index + 1;
      end
    end
    pattern = 8'h1f;
    for (index = CW_SECDED_WEIGHT3_COLS; index < CW_TCM_DATA_W; index = index + 1) begin
      cw_secded_data_row[index] = ((pattern >> row) & 1) != 0;
      pattern = {pattern[CW_TCM_CHECK_W-2:0], pattern[CW_TCM_CHECK_W-1]};
    end
  end
endfunction

// address columns: every second weight-4 pattern with the top bit set, in ascending order
// even weight keeps a wrong address from looking like a single-bit error, the common top bit
// keeps one, two or three address bits from cancelling out, and the skipped patterns give the
// set full rank
function [CW_SECDED_MASK_W-1:0] cw_secded_addr_row;
  input integer row;
  integer value;
  integer rank;
  integer index;
  begin
    cw_secded_addr_row = {CW_SECDED_MASK_W{1'b0}};
    rank = 0;
    index = 0;
    for (value = CW_SECDED_PATTERNS / 2; value < CW_SECDED_PATTERNS; value = value + 1) begin
      if (cw_secded_weight(value) == 4) begin
        if ((rank & 1) == 0) begin
          cw_secded_addr_row[index] = ((value >> row) & 1) != 0;
          index = index + 1;
        end
        rank = rank + 1;
      end
    end
  end
endfunction

/* verilator lint_on VARHIDDEN */
// verilator lint_on UNUSEDPARAM
