module cw_wdg (
    clk,
    por_n,
    cfg_run,
    cfg_wdg_en,
    cfg_wdg_min,
    cfg_wdg_max,
    wdg_kick,
    wdg_fault,
    wdg_safe
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"

  input wire clk;
  input wire por_n;

  input wire cfg_run;
  input wire cfg_wdg_en;
  input wire [CW_REG_DATA_W-1:0] cfg_wdg_min;
  input wire [CW_REG_DATA_W-1:0] cfg_wdg_max;
  input wire wdg_kick;

  // expiry report and own safe-state path
  output reg wdg_fault;
  output reg wdg_safe;

  reg wdg_active_q;
  reg [CW_REG_DATA_W-1:0] wdg_count_q;

  wire wdg_on;
  wire wdg_kick_early;
  wire wdg_late;

  // the window opens when run is set, so a long reload in functional reset cannot expire it
  assign wdg_on = cfg_wdg_en && cfg_run && !wdg_safe;
  assign wdg_kick_early = wdg_active_q && wdg_kick && (wdg_count_q < cfg_wdg_min);

  // the count is zero in the cycle the window opens, where only a maximum of zero expires
  assign wdg_late = !wdg_kick && (wdg_active_q ? (wdg_count_q >= cfg_wdg_max) :
      (cfg_wdg_max == {CW_REG_DATA_W{1'b0}}));

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      wdg_active_q <= 1'b0;
      wdg_count_q <= {CW_REG_DATA_W{1'b0}};
      wdg_fault <= 1'b0;
      wdg_safe <= 1'b0;
    end else begin
      wdg_fault <= 1'b0;
      if (!wdg_on) begin
        wdg_active_q <= 1'b0;
        wdg_count_q  <= {CW_REG_DATA_W{1'b0}};
      end else if (wdg_kick_early || wdg_late) begin
        wdg_active_q <= 1'b0;
        wdg_fault <= 1'b1;
        wdg_safe <= 1'b1;
      end else if (!wdg_active_q || wdg_kick) begin
        wdg_active_q <= 1'b1;
        wdg_count_q  <= {{(CW_REG_DATA_W - 1) {1'b0}}, 1'b1};
      end else begin
        wdg_count_q <= wdg_count_q + 1'b1;
      end
    end
  end

endmodule
