module cw_tcm_init (
    clk,
    rst_n,
    por_rst_n,
    init_run,
    init_write,
    init_row,
    init_done
);

  `include "cw_params.vh"

  localparam [CW_TCM_ROW_W-1:0] INIT_LAST_ROW = {CW_TCM_ROW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire por_rst_n;
  input wire init_run;
  output wire init_write;
  output wire [CW_TCM_ROW_W-1:0] init_row;
  output wire init_done;

  reg [CW_TCM_ROW_W-1:0] init_row_q;
  reg init_done_q;

  assign init_write = init_run & ~init_done_q;
  assign init_row   = init_row_q;
  assign init_done  = init_done_q;

  // the row counter restarts with every functional reset, so a sweep cut by
  // a reset starts again from row zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q <= {CW_TCM_ROW_W{1'b0}};
    end else if (init_write) begin
      init_row_q <= init_row_q + 1'b1;
    end
  end

  // done flag in the power-on domain
  always @(posedge clk or negedge por_rst_n) begin
    if (!por_rst_n) begin
      init_done_q <= 1'b0;
    end else if (init_write && init_row_q == INIT_LAST_ROW) begin
      init_done_q <= 1'b1;
    end
  end

endmodule
