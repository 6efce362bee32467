module cw_core_ckpt (
    clk,
    rst_n,
    ctl_flush,
    ckpt_req,
    ctl_tap,
    ckpt_boundary,
    ckpt_arch_words,
    ckpt_hold,
    ckpt_tap_valid,
    ckpt_tap_data,
    sig_value
);

  `include "cw_params.vh"
  `include "cw_arch.vh"

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] CKPT_IDLE = 2'd0;
  localparam [STATE_W-1:0] CKPT_FREEZE = 2'd1;
  localparam [STATE_W-1:0] CKPT_TAP = 2'd2;
  localparam ARCH_W = CW_ARCH_WORDS * CW_XLEN;
  localparam TAP_CSR_W = (CW_TAP_WORDS - 1) * CW_XLEN;

  input wire clk;
  input wire rst_n;
  input wire ctl_flush;
  input wire ckpt_req;
  input wire ctl_tap;
  input wire ckpt_boundary;
  input wire [ARCH_W-1:0] ckpt_arch_words;
  output wire ckpt_hold;
  output wire ckpt_tap_valid;
  output wire [CW_TAP_W-1:0] ckpt_tap_data;
  output wire [CW_XLEN-1:0] sig_value;

  reg [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_next;

  // freeze sequence
  always @(*) begin
    state_next = state_q;
    case (state_q)
      CKPT_IDLE: if (ckpt_req) state_next = ckpt_boundary ? CKPT_TAP : CKPT_FREEZE;
      CKPT_FREEZE: if (ckpt_boundary) state_next = CKPT_TAP;
      CKPT_TAP: state_next = ckpt_req ? CKPT_FREEZE : CKPT_IDLE;
      default: state_next = CKPT_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CKPT_IDLE;
    end else if (ctl_flush) begin
      state_q <= CKPT_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  assign ckpt_hold = (state_q != CKPT_IDLE);
  assign ckpt_tap_valid = (state_q == CKPT_TAP) || ctl_tap;

  // The tap reads the architectural flops directly. They hold the retired state in every cycle,
  // because apart from mcycle and the restore port only the event completing in writeback writes
  // them, on the edge that also loads the registered retire port.
  wire [TAP_CSR_W-1:0] tap_csr = ckpt_arch_words[ARCH_W-1:CW_ARCH_MODE*CW_XLEN];
  wire [  CW_XLEN-1:0] tap_pc = ckpt_arch_words[CW_ARCH_PC*CW_XLEN+:CW_XLEN];
  assign ckpt_tap_data = {CW_TAP_W{ckpt_tap_valid}} & {tap_csr, tap_pc};

  // signature, every word rotated by its index so that equal flips in two words do not cancel
  reg [CW_XLEN-1:0] fold;
  reg [CW_XLEN-1:0] sig_q;
  reg [CW_XLEN-1:0] word;
  integer i;

  always @(*) begin
    fold = {CW_XLEN{1'b0}};
    for (i = 0; i < CW_ARCH_WORDS; i = i + 1) begin
      word = ckpt_arch_words[i*CW_XLEN+:CW_XLEN];
      fold = fold ^ ((word << i) | (word >> (CW_XLEN - i)));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_q <= {CW_XLEN{1'b0}};
    end else if (ctl_flush) begin
      sig_q <= {CW_XLEN{1'b0}};
    end else begin
      sig_q <= fold;
    end
  end

  assign sig_value = sig_q;

endmodule
