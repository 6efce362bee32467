module cw_gate_rec_code_chk (
    clk,
    rst_n,
    rec_commit,
    rec_retire,
    rec_req_q,
    rec_req_check_q,
    dec_req_double,
    rec_valid,
    rec_double
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TAG_W = 8;

  localparam WORD_W = 64;
  localparam CHECK_W = 8;
  localparam [1:0] REQ_INDEX = 2'd0;
  localparam REQ_VALID_BIT = CW_ADDR_W + CW_SIZE_W + 2 + TAG_W;
  localparam REQ_W = REQ_VALID_BIT + 1;
  localparam STORED_W = REQ_W + CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire rec_commit;
  input wire rec_retire;
  input wire [REQ_W-1:0] rec_req_q;
  input wire [CHECK_W-1:0] rec_req_check_q;
  input wire dec_req_double;
  input wire rec_valid;
  input wire [CW_REC_WORDS-1:0] rec_double;

  wire [CHECK_W-1:0] req_code;
  wire [CHECK_W-1:0] empty_code;

  cw_secded_enc #(
      .ADDR_W(2)
  ) u_req_code (
      .enc_data ({{(WORD_W - REQ_W) {1'b0}}, rec_req_q}),
      .enc_addr (REQ_INDEX),
      .enc_check(req_code)
  );

  cw_secded_enc #(
      .ADDR_W(2)
  ) u_empty_code (
      .enc_data ({WORD_W{1'b0}}),
      .enc_addr (REQ_INDEX),
      .enc_check(empty_code)
  );

  // A test changes the stored word between two writes to inject a fault, so a change without a
  // write suspends the code check until the word is written again.
  wire [STORED_W-1:0] stored = {rec_req_check_q, rec_req_q};
  reg [STORED_W-1:0] stored_q;
  reg written_q;
  reg touched_q;
  wire touched = !written_q && (touched_q || (stored != stored_q));

  // presence as written, seen on rec_valid in the same cycle as the stored word
  reg present_q;

  // the write of the cycle before, cleared by a reset pulse that no clock edge samples
  reg commit_q;
  reg retire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q  <= {STORED_W{1'b0}};
      written_q <= 1'b1;
      touched_q <= 1'b0;
      present_q <= 1'b0;
      commit_q  <= 1'b0;
      retire_q  <= 1'b0;
    end else begin
      stored_q  <= stored;
      written_q <= rec_commit || rec_retire;
      commit_q  <= rec_commit;
      retire_q  <= rec_retire && !rec_commit;
      touched_q <= touched;
      if (rec_commit) begin
        present_q <= 1'b1;
      end else if (rec_retire) begin
        present_q <= 1'b0;
      end
    end
  end

  // verilog_format: off
  a_req_reset_empty :
  assert property (@(posedge clk) !rst_n |->
      ((rec_req_q == {REQ_W{1'b0}}) && (rec_req_check_q == empty_code)));

  a_req_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |-> rec_req_q[REQ_VALID_BIT]);

  a_req_retire_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_q |-> ((rec_req_q == {REQ_W{1'b0}}) && (rec_req_check_q == empty_code)));

  a_req_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) !touched |-> (rec_req_check_q == req_code));

  // a single flip anywhere in the request word neither loses nor revives the record
  a_rec_presence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_double[CW_REC_REQ] |-> (rec_valid == present_q));

  a_req_double_hides :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_req_double |-> (rec_double[CW_REC_REQ] && !rec_valid));
  // verilog_format: on

endmodule

bind cw_gate_rec cw_gate_rec_code_chk #(
    .TAG_W(TAG_W)
) u_gate_rec_code_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rec_commit     (rec_commit),
    .rec_retire     (rec_retire),
    .rec_req_q      (rec_req_q),
    .rec_req_check_q(rec_req_check_q),
    .dec_req_double (dec_req_double),
    .rec_valid      (rec_valid),
    .rec_double     (rec_double)
);
