// kept as its own instance so that synthesis never merges the two copies in the top
(* keep_hierarchy *)
module cw_cmp_pass (
    pass_rail_a,
    pass_rail_b_n,
    pass_window_a,
    pass_window_b,
    pass_ok
);

  input wire pass_rail_a;
  input wire pass_rail_b_n;
  input wire pass_window_a;
  input wire pass_window_b;
  output wire pass_ok;

  // in a self-test window the comparator not under test decides alone
  assign pass_ok = pass_window_a ? pass_rail_b_n :
      (pass_window_b ? ~pass_rail_a : (~pass_rail_a & pass_rail_b_n));

endmodule
