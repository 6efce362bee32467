module cw_tap_fold (
    fold_tap,
    fold_value
);

  `include "cw_params.vh"
  `include "cw_arch.vh"

  input wire [CW_TAP_W-1:0] fold_tap;
  output reg [CW_XLEN-1:0] fold_value;

  integer word;
  reg [CW_XLEN-1:0] fold_word;

  // each word is rotated left by its index before the xor, so the same bit of
  // two neighbouring words lands on two different fold bits and cannot cancel
  always @(*) begin
    fold_value = {CW_XLEN{1'b0}};
    for (word = 0; word < CW_TAP_WORDS; word = word + 1) begin
      fold_word  = fold_tap[word*CW_XLEN+:CW_XLEN];
      fold_value = fold_value ^ ((fold_word << word) | (fold_word >> (CW_XLEN - word)));
    end
  end

endmodule
