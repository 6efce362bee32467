module cw_rst_sync (
    clk,
    por_n,
    rst_n,
    por_rst_n,
    func_quiesce,
    func_rst_n
);

  localparam SYNC_STAGES = 2;

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // power-on domain reset: asynchronous assertion, synchronized release
  output wire por_rst_n;

  // functional domain: quiesce first, then reset from a flop
  output reg func_quiesce;
  output reg func_rst_n;

  reg [SYNC_STAGES-2:0] por_meta_q;
  reg por_sync_q;
  reg [SYNC_STAGES-1:0] rst_sync_q;
  wire func_request_n;

  // por_n clears every flop here at once, so it also asserts the functional reset
  // without waiting for the clock
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      por_meta_q <= {(SYNC_STAGES - 1) {1'b0}};
      por_sync_q <= 1'b0;
      rst_sync_q <= {SYNC_STAGES{1'b0}};
    end else begin
      {por_sync_q, por_meta_q} <= {por_meta_q, 1'b1};
      rst_sync_q <= {rst_sync_q[SYNC_STAGES-2:0], rst_n};
    end
  end

  // rst_sync_q is cleared by por_n as well, so it carries the power-on release too
  assign por_rst_n = por_sync_q;
  assign func_request_n = rst_sync_q[SYNC_STAGES-1];

  // rst_n alone is taken through the synchronizer in both directions: quiesce is
  // raised one cycle before the reset flop clears, so no sram access or
  // power-on capture is cut by the asynchronous clear
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      func_quiesce <= 1'b1;
      func_rst_n   <= 1'b0;
    end else begin
      func_quiesce <= ~func_request_n;
      func_rst_n   <= func_rst_n ? ~func_quiesce : func_request_n;
    end
  end

endmodule
