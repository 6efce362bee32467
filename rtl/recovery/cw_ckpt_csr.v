module cw_ckpt_csr (
    clk,
    rst_n,
    cfg_boot_addr,
    tap_write,
    tap_buffer,
    tap_data,
    rd_buffer,
    rd_index,
    rd_code
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_tcm_defs.vh"
  `include "cw_recovery.vh"

  parameter WORDS = CW_ARCH_WORDS;
  parameter DATA_W = CW_XLEN;

  localparam BUFFERS = 2;
  localparam CODE_W = CW_RESTORE_CODE_W;

  // smaller sizes keep the pc and the csrs below index WORDS, each with its low DATA_W bits
  localparam KEPT_WORDS = (WORDS > CW_ARCH_MODE) ? WORDS - CW_ARCH_MODE + 1 : 1;
  localparam KEPT_W = CW_TCM_CHECK_W + DATA_W;
  localparam BUFFER_W = KEPT_WORDS * KEPT_W;
  localparam [CW_XLEN-1:0] KEPT_MASK = {CW_XLEN{1'b1}} >> (CW_XLEN - DATA_W);

  // reset image words that are not zero
  localparam [CW_XLEN-1:0] RESET_MODE = {{(CW_XLEN - CW_MODE_PRIV_W) {1'b0}}, CW_PRIV_M};
  localparam [CW_XLEN-1:0] RESET_MSTATUS = 64'h0000_0002_0000_0000;
  localparam [CW_XLEN-1:0] RESET_DCSR = 64'h0000_0000_4000_0003;

  input wire clk;
  input wire rst_n;
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;

  // tap copy
  input wire tap_write;
  input wire tap_buffer;
  input wire [CW_TAP_W-1:0] tap_data;

  // restore read, combinational
  input wire rd_buffer;
  input wire [CW_ARCH_IDX_W-1:0] rd_index;
  output wire [CODE_W-1:0] rd_code;

  reg reset_image_q;
  wire [BUFFER_W-1:0] tap_codes;
  wire [BUFFER_W-1:0] buffer_codes[0:BUFFERS-1];
  wire [BUFFER_W-1:0] read_codes;
  wire [KEPT_W-1:0] read_chain[0:KEPT_WORDS];
  reg [CW_XLEN-1:0] image_data;
  wire [CW_XLEN-1:0] image_kept;
  wire [CW_XLEN-1:0] read_data;
  wire [CW_TCM_CHECK_W-1:0] image_check;

  // tap words with their check bits, word 0 is the pc and word k is arch index 31 + k
  genvar word;
  generate
    for (word = 0; word < KEPT_WORDS; word = word + 1) begin : g_tap_enc
      localparam [CW_ARCH_IDX_W-1:0] WORD_INDEX =
          (word == 0) ? CW_ARCH_PC : CW_ARCH_MODE + word - 1;
      wire [DATA_W-1:0] word_data = tap_data[word*CW_XLEN+:DATA_W];
      wire [CW_TCM_CHECK_W-1:0] word_check;

      cw_secded_enc #(
          .ADDR_W(CW_ARCH_IDX_W)
      ) u_enc (
          .enc_data (tap_data[word*CW_XLEN+:CW_XLEN] & KEPT_MASK),
          .enc_addr (WORD_INDEX),
          .enc_check(word_check)
      );

      assign tap_codes[word*KEPT_W+:KEPT_W] = {word_check, word_data};
    end
  endgenerate

  // buffer 0 reads as the reset image until its first load, so these data flops have no reset
  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      reg [BUFFER_W-1:0] codes_q;

      always @(posedge clk) begin
        if (tap_write && (tap_buffer == buffer)) begin
          codes_q <= tap_codes;
        end
      end

      assign buffer_codes[buffer] = codes_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_image_q <= 1'b1;
    end else if (tap_write && !tap_buffer) begin
      reset_image_q <= 1'b0;
    end
  end

  // stored word read
  assign read_codes = rd_buffer ? buffer_codes[1] : buffer_codes[0];
  assign read_chain[0] = {KEPT_W{1'b0}};

  generate
    for (word = 0; word < KEPT_WORDS; word = word + 1) begin : g_read
      localparam [CW_ARCH_IDX_W-1:0] WORD_INDEX =
          (word == 0) ? CW_ARCH_PC : CW_ARCH_MODE + word - 1;
      wire word_hit = (rd_index == WORD_INDEX);

      wire [KEPT_W-1:0] word_code = read_codes[word*KEPT_W+:KEPT_W];

      assign read_chain[word+1] = read_chain[word] | ({KEPT_W{word_hit}} & word_code);
    end
  endgenerate

  // reset image read
  always @(*) begin
    case (rd_index)
      CW_ARCH_PC: image_data = {{(CW_XLEN - CW_ADDR_W) {1'b0}}, cfg_boot_addr};
      CW_ARCH_MODE: image_data = RESET_MODE;
      CW_ARCH_MSTATUS: image_data = RESET_MSTATUS;
      CW_ARCH_DCSR: image_data = RESET_DCSR;
      default: image_data = {CW_XLEN{1'b0}};
    endcase
  end

  assign image_kept = image_data & KEPT_MASK;

  cw_secded_enc #(
      .ADDR_W(CW_ARCH_IDX_W)
  ) u_image_enc (
      .enc_data (image_kept),
      .enc_addr (rd_index),
      .enc_check(image_check)
  );

  generate
    if (DATA_W < CW_XLEN) begin : g_pad
      assign read_data = {{(CW_XLEN - DATA_W) {1'b0}}, read_chain[KEPT_WORDS][DATA_W-1:0]};
    end else begin : g_full
      assign read_data = read_chain[KEPT_WORDS][DATA_W-1:0];
    end
  endgenerate

  assign rd_code = (reset_image_q && !rd_buffer) ? {image_check, image_kept} :
      {read_chain[KEPT_WORDS][KEPT_W-1:DATA_W], read_data};

endmodule
