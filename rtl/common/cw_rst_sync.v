module cw_rst_sync (
    clk,
    por_n,
    rst_n,
    por_rst_n,
    func_quiesce,
    func_rst_n
);

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // power-on domain reset: asynchronous assertion, synchronized release
  output wire por_rst_n;

  // functional domain: quiesce first, then reset from a flop
  output reg func_quiesce;
  output reg func_rst_n;

  wire func_request_n;
  wire func_run_next;

  // the next-state logic reads an inverted copy of the reset state, so func_rst_n and its reset
  // tree feed no logic here, because synthesis would merge an equal copy back into func_rst_n
  // and put the fanout of the tree on this feedback path
  reg  func_hold_q;

  // por_n clears both synchronizers at once, so it also asserts the functional reset
  // without waiting for the clock
  cw_sync #(
      .RESET_VALUE(1'b0)
  ) u_por_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .sync_in (1'b1),
      .sync_out(por_rst_n)
  );

  // the rst_n synchronizer is cleared by por_n as well, so it carries the power-on release too
  cw_sync #(
      .RESET_VALUE(1'b0)
  ) u_rst_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .sync_in (rst_n),
      .sync_out(func_request_n)
  );

  // rst_n alone is taken through the synchronizer in both directions: quiesce is
  // raised one cycle before the reset flop clears, so no sram access or
  // power-on capture is cut by the asynchronous clear
  assign func_run_next = func_hold_q ? func_request_n : ~func_quiesce;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      func_quiesce <= 1'b1;
      func_hold_q  <= 1'b1;
      func_rst_n   <= 1'b0;
    end else begin
      func_quiesce <= ~func_request_n;
      func_hold_q  <= ~func_run_next;
      func_rst_n   <= func_run_next;
    end
  end

endmodule
