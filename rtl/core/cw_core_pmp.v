module cw_core_pmp (
    pmp_cfg,
    pmp_addr,
    pmp_mask,
    chk_addr,
    chk_size,
    chk_priv,
    chk_read_fault,
    chk_write_fault,
    chk_exec_fault
);

  `include "cw_params.vh"
  `include "cw_arch.vh"
  `include "cw_core_defs.vh"


  localparam PHYS_ADDR_W = CW_PMP_ADDR_W + 2;
  localparam PAIR_ADDR_W = CW_PMP_ADDR_W - 1;

  input wire [CW_PMP_ENTRIES*CW_PMP_CFG_W-1:0] pmp_cfg;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] pmp_addr;
  input wire [CW_PMP_ENTRIES*CW_PMP_ADDR_W-1:0] pmp_mask;
  // accesses are naturally aligned, so the byte offset never changes a match
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_XLEN-1:0] chk_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CW_SIZE_W-1:0] chk_size;
  input wire [CW_PRIV_W-1:0] chk_priv;

  output wire chk_read_fault;
  output wire chk_write_fault;
  output wire chk_exec_fault;

  // a doubleword covers two 4-byte words that share address bits 55:3, so every bound is
  // compared once on those bits and each word only adds its own bit 2
  wire chk_in_range = (chk_addr[CW_XLEN-1:PHYS_ADDR_W] == {(CW_XLEN - PHYS_ADDR_W) {1'b0}});
  wire chk_double = (chk_size == CW_SIZE_D);
  wire [PAIR_ADDR_W-1:0] chk_pair = chk_addr[PHYS_ADDR_W-1:3];
  wire chk_first_bit = chk_addr[2] && !chk_double;
  wire chk_last_bit = chk_addr[2] || chk_double;
  wire [CW_PMP_ADDR_W-1:0] chk_word = chk_addr[PHYS_ADDR_W-1:2];

  // first and last word at or above each pmpaddr
  wire [CW_PMP_ENTRIES-1:0] pmp_first_ge;
  wire [CW_PMP_ENTRIES-1:0] pmp_last_ge;
  wire [CW_PMP_ENTRIES-1:0] pmp_match_any;
  wire [CW_PMP_ENTRIES-1:0] pmp_match_all;

  genvar i;

  generate
    for (i = 0; i < CW_PMP_ENTRIES; i = i + 1) begin : g_entry
      wire [CW_PMP_ADDR_W-1:0] pmp_bound = pmp_addr[i*CW_PMP_ADDR_W+:CW_PMP_ADDR_W];
      wire [CW_PMP_A_W-1:0] pmp_mode = pmp_cfg[i*CW_PMP_CFG_W+CW_PMP_A_LSB+:CW_PMP_A_W];
      wire pmp_pair_gt = (chk_pair > pmp_bound[CW_PMP_ADDR_W-1:1]);
      wire pmp_pair_eq = (chk_pair == pmp_bound[CW_PMP_ADDR_W-1:1]);
      wire pmp_first_eq = pmp_pair_eq && (chk_first_bit == pmp_bound[0]);
      wire pmp_last_eq = pmp_pair_eq && (chk_last_bit == pmp_bound[0]);
      wire pmp_first_lo;
      wire pmp_last_lo;
      wire pmp_first_tor;
      wire pmp_last_tor;
      wire [CW_PMP_ADDR_W-1:0] pmp_napot_care = pmp_mask[i*CW_PMP_ADDR_W+:CW_PMP_ADDR_W];
      wire pmp_napot_hit = (((chk_word ^ pmp_bound) & pmp_napot_care) == {CW_PMP_ADDR_W{1'b0}});
      reg pmp_hit_first;
      reg pmp_hit_last;

      assign pmp_first_ge[i] = pmp_pair_gt || (pmp_pair_eq && (chk_first_bit || !pmp_bound[0]));
      assign pmp_last_ge[i]  = pmp_pair_gt || (pmp_pair_eq && (chk_last_bit || !pmp_bound[0]));

      // entry 0 has zero as its lower bound
      if (i == 0) begin : g_base
        assign pmp_first_lo = 1'b1;
        assign pmp_last_lo  = 1'b1;
      end else begin : g_prev
        assign pmp_first_lo = pmp_first_ge[i-1];
        assign pmp_last_lo  = pmp_last_ge[i-1];
      end

      assign pmp_first_tor = pmp_first_lo && !pmp_first_ge[i];
      assign pmp_last_tor  = pmp_last_lo && !pmp_last_ge[i];

      always @(*) begin
        case (pmp_mode)
          CW_PMP_A_TOR: begin
            pmp_hit_first = pmp_first_tor;
            pmp_hit_last  = pmp_last_tor;
          end
          CW_PMP_A_NA4: begin
            pmp_hit_first = pmp_first_eq;
            pmp_hit_last  = pmp_last_eq;
          end
          CW_PMP_A_NAPOT: begin
            pmp_hit_first = pmp_napot_hit;
            pmp_hit_last  = pmp_napot_hit;
          end
          default: begin
            pmp_hit_first = 1'b0;
            pmp_hit_last  = 1'b0;
          end
        endcase
      end

      assign pmp_match_any[i] = chk_in_range && (pmp_hit_first || pmp_hit_last);
      assign pmp_match_all[i] = chk_in_range && pmp_hit_first && pmp_hit_last;
    end
  endgenerate

  // lowest matching entry decides
  reg pmp_hit;
  reg pmp_hit_all;
  reg [CW_PMP_CFG_W-1:0] pmp_hit_cfg;
  integer k;

  always @(*) begin
    pmp_hit = 1'b0;
    pmp_hit_all = 1'b0;
    pmp_hit_cfg = {CW_PMP_CFG_W{1'b0}};
    for (k = CW_PMP_ENTRIES - 1; k >= 0; k = k - 1) begin
      if (pmp_match_any[k]) begin
        pmp_hit = 1'b1;
        pmp_hit_all = pmp_match_all[k];
        pmp_hit_cfg = pmp_cfg[k*CW_PMP_CFG_W+:CW_PMP_CFG_W];
      end
    end
  end

  // one fault per access kind
  // The access kind is not an input, because a port that every instance ties off gets no port
  // budget from the island timing. Each user picks the faults of its own kinds of access.
  wire chk_machine = (chk_priv == CW_PRIV_M);
  wire pmp_enforced = !chk_machine || pmp_hit_cfg[CW_PMP_L_BIT];
  wire pmp_partial = pmp_hit && !pmp_hit_all;
  wire pmp_unmatched = !pmp_hit && !chk_machine;

  assign chk_read_fault = pmp_partial || pmp_unmatched ||
      (pmp_hit && pmp_enforced && !pmp_hit_cfg[CW_PMP_R_BIT]);
  assign chk_write_fault = pmp_partial || pmp_unmatched ||
      (pmp_hit && pmp_enforced && !pmp_hit_cfg[CW_PMP_W_BIT]);
  assign chk_exec_fault = pmp_partial || pmp_unmatched ||
      (pmp_hit && pmp_enforced && !pmp_hit_cfg[CW_PMP_X_BIT]);

endmodule
