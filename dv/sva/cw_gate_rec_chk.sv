module cw_gate_rec_chk (
    clk,
    rst_n,
    rec_valid,
    rec_done,
    rec_write,
    rec_priv,
    rec_err,
    rec_single,
    rec_double,
    gate_replay_mismatch
);

  `include "cw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire rec_valid;
  input wire rec_done;
  input wire rec_write;
  input wire rec_priv;
  input wire rec_err;
  input wire [CW_REC_WORDS-1:0] rec_single;
  input wire [CW_REC_WORDS-1:0] rec_double;
  input wire gate_replay_mismatch;

  // builds without the rollback path have no record, so its port stays quiet
  generate
    if (CW_HAS_ROLLBACK == 0) begin : g_no_record
      a_no_record_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(rec_valid || rec_done || rec_write || rec_priv || rec_err || (|rec_single) ||
            (|rec_double) || gate_replay_mismatch));
    end else begin : g_record
      a_record_flags :
      assert property (@(posedge clk) disable iff (!rst_n) !(|(rec_single & rec_double)));
    end
  endgenerate

endmodule

bind cw_gate cw_gate_rec_chk u_gate_rec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rec_valid(rec_valid),
    .rec_done(rec_done),
    .rec_write(rec_write),
    .rec_priv(rec_priv),
    .rec_err(rec_err),
    .rec_single(rec_single),
    .rec_double(rec_double),
    .gate_replay_mismatch(gate_replay_mismatch)
);
