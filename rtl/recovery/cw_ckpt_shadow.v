module cw_ckpt_shadow (
    clk,
    rst_n,
    wr_valid,
    wr_index,
    wr_data,
    view_switch,
    view_revert,
    rd_current,
    rd_index,
    rd_code
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  parameter WORDS = CW_ARCH_WORDS;
  parameter DATA_W = CW_XLEN;

  // smaller sizes keep the registers below index WORDS, each with its low DATA_W bits
  localparam KEPT_REGS = (WORDS < CW_REGS) ? WORDS : CW_REGS;
  localparam INDEX_PAD_W = CW_ARCH_IDX_W - CW_REG_IDX_W;
  localparam KEPT_W = CW_TCM_CHECK_W + DATA_W;
  localparam [CW_XLEN-1:0] KEPT_MASK = {CW_XLEN{1'b1}} >> (CW_XLEN - DATA_W);

  input wire clk;
  input wire rst_n;

  // verified register write
  input wire wr_valid;
  input wire [CW_REG_IDX_W-1:0] wr_index;
  input wire [CW_XLEN-1:0] wr_data;

  // view control
  input wire view_switch;
  input wire view_revert;

  // checkpoint or current view read
  input wire rd_current;
  input wire [CW_REG_IDX_W-1:0] rd_index;
  output wire [CW_RESTORE_CODE_W-1:0] rd_code;

  wire [CW_TCM_CHECK_W-1:0] wr_check;
  wire [KEPT_W-1:0] wr_code;
  wire [CW_REGS*KEPT_W-1:0] ckpt_codes;
  wire [CW_REGS-1:0] ckpt_zero;
  wire [CW_REGS*KEPT_W-1:0] current_codes;
  wire [CW_REGS-1:0] current_zero;
  wire [CW_REGS*KEPT_W-1:0] read_codes;
  wire [CW_REGS-1:0] read_zero;
  wire [CW_TCM_CHECK_W-1:0] zero_check;
  wire [KEPT_W-1:0] stored_code;
  wire [CW_XLEN-1:0] stored_data;

  // write codeword, arch index of xN is N
  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_wr_enc (
      .enc_data (wr_data & KEPT_MASK),
      .enc_addr ({{INDEX_PAD_W{1'b0}}, wr_index}),
      .enc_check(wr_check)
  );

  assign wr_code = {wr_check, wr_data[DATA_W-1:0]};

  // x0 has no shadow and reads as the zero codeword of index 0
  assign ckpt_codes[KEPT_W-1:0] = {KEPT_W{1'b0}};
  assign ckpt_zero[0] = 1'b1;
  assign current_codes[KEPT_W-1:0] = {KEPT_W{1'b0}};
  assign current_zero[0] = 1'b1;

  // two codewords per register, where view_sel_q names the one that holds the checkpoint view
  // and verified writes go to the other one, the current view while the register is dirty
  genvar reg_index;
  generate
    for (reg_index = 1; reg_index < KEPT_REGS; reg_index = reg_index + 1) begin : g_reg
      reg [KEPT_W-1:0] view0_q;
      reg [KEPT_W-1:0] view1_q;
      reg view_sel_q;
      reg dirty_q;
      reg reset_view_q;
      wire write_hit;
      wire switch_view;

      assign write_hit   = wr_valid && (wr_index == reg_index);
      assign switch_view = view_switch && (dirty_q || write_hit);

      // data views are not reset, reset_view_q covers them until the first switch
      always @(posedge clk) begin
        if (write_hit && view_sel_q) begin
          view0_q <= wr_code;
        end
        if (write_hit && !view_sel_q) begin
          view1_q <= wr_code;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          view_sel_q   <= 1'b0;
          dirty_q      <= 1'b0;
          reset_view_q <= 1'b1;
        end else begin
          if (switch_view) begin
            view_sel_q   <= !view_sel_q;
            reset_view_q <= 1'b0;
          end

          if (view_revert || view_switch) begin
            dirty_q <= 1'b0;
          end else if (write_hit) begin
            dirty_q <= 1'b1;
          end
        end
      end

      assign ckpt_codes[reg_index*KEPT_W+:KEPT_W] = view_sel_q ? view1_q : view0_q;
      assign ckpt_zero[reg_index] = reset_view_q;

      // a dirty register holds its current value in the other codeword
      assign current_codes[reg_index*KEPT_W+:KEPT_W] = (view_sel_q ^ dirty_q) ? view1_q : view0_q;
      assign current_zero[reg_index] = reset_view_q && !dirty_q;
    end

    for (reg_index = KEPT_REGS; reg_index < CW_REGS; reg_index = reg_index + 1) begin : g_absent
      assign ckpt_codes[reg_index*KEPT_W+:KEPT_W] = {KEPT_W{1'b0}};
      assign ckpt_zero[reg_index] = 1'b1;
      assign current_codes[reg_index*KEPT_W+:KEPT_W] = {KEPT_W{1'b0}};
      assign current_zero[reg_index] = 1'b1;
    end
  endgenerate

  assign read_codes = rd_current ? current_codes : ckpt_codes;
  assign read_zero  = rd_current ? current_zero : ckpt_zero;

  // view read
  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_zero_enc (
      .enc_data ({CW_XLEN{1'b0}}),
      .enc_addr ({{INDEX_PAD_W{1'b0}}, rd_index}),
      .enc_check(zero_check)
  );

  assign stored_code = read_codes[rd_index*KEPT_W+:KEPT_W];

  generate
    if (DATA_W < CW_XLEN) begin : g_pad
      assign stored_data = {{(CW_XLEN - DATA_W) {1'b0}}, stored_code[DATA_W-1:0]};
    end else begin : g_full
      assign stored_data = stored_code[DATA_W-1:0];
    end
  endgenerate

  assign rd_code = read_zero[rd_index] ? {zero_check, {CW_XLEN{1'b0}}} :
      {stored_code[KEPT_W-1:DATA_W], stored_data};

endmodule
