module cw_fault (
    clk,
    por_n,
    src_fault,
    src_ecc_addr,
    src_bus_addr,
    cfg_run,
    cfg_irq_en,
    cfg_react_timeout,
    cfg_errpin_period,
    flt_clear,
    flt_ack,
    flt_safe_req,
    flt_status,
    flt_first,
    flt_alarm_count,
    flt_rollback_count,
    flt_corr_count,
    flt_ecc_addr,
    flt_bus_addr,
    flt_halt,
    flt_quiesce,
    fault_irq,
    err_pin,
    safe_state
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_fault.vh"

  input wire clk;
  input wire por_n;

  // source pulses, one per event
  input wire [CW_FAULT_SRC_W-1:0] src_fault;
  input wire [CW_ADDR_W-1:0] src_ecc_addr;
  input wire [CW_ADDR_W-1:0] src_bus_addr;

  // configuration and software actions
  input wire cfg_run;
  input wire [CW_IRQ_EN_W-1:0] cfg_irq_en;
  input wire [CW_REG_DATA_W-1:0] cfg_react_timeout;
  input wire [CW_REG_DATA_W-1:0] cfg_errpin_period;
  input wire [CW_FAULT_SRC_W-1:0] flt_clear;
  input wire flt_ack;
  input wire flt_safe_req;

  // status registers
  output reg [CW_FAULT_SRC_W-1:0] flt_status;
  output reg [CW_FAULT_SRC_W-1:0] flt_first;
  output reg [CW_REG_DATA_W-1:0] flt_alarm_count;
  output reg [CW_REG_DATA_W-1:0] flt_rollback_count;
  output reg [CW_REG_DATA_W-1:0] flt_corr_count;
  output reg [CW_ADDR_W-1:0] flt_ecc_addr;
  output reg [CW_ADDR_W-1:0] flt_bus_addr;

  // reaction
  output wire flt_halt;
  output wire flt_quiesce;
  output reg fault_irq;
  output reg err_pin;
  output reg safe_state;

  reg react_active_q;
  reg [CW_REG_DATA_W-1:0] react_left_q;
  reg react_expire_q;
  reg [CW_REG_DATA_W-1:0] errpin_count_q;

  wire [CW_FAULT_SRC_W-1:0] class_corrected;
  wire [CW_FAULT_SRC_W-1:0] class_recovered;
  wire [CW_FAULT_SRC_W-1:0] class_fatal;

  wire src_escalated;
  wire [CW_FAULT_SRC_W-1:0] src_all;
  wire [CW_FAULT_SRC_W-1:0] status_next;
  wire [CW_FAULT_SRC_W-1:0] src_fatal;
  wire src_ecc;
  wire src_bus;
  wire src_corr_count;
  wire src_alarm_any;
  wire src_recovered_any;
  wire [CW_REG_DATA_W:0] alarm_count_sum;
  wire [CW_REG_DATA_W-1:0] errpin_count_next;

  genvar source;

  // class masks from the class map, as assignments because an always block that reads only
  // constants never runs in an event-driven simulator
  generate
    for (source = 0; source < CW_FAULT_SRC_W; source = source + 1) begin : g_class
      wire [CW_FAULT_CLASS_W-1:0] source_class;

      assign source_class = CW_FAULT_CLASS_MAP[CW_FAULT_CLASS_W*source+:CW_FAULT_CLASS_W];
      assign class_corrected[source] = (source_class == CW_CLASS_CORRECTED);
      assign class_recovered[source] = (source_class == CW_CLASS_RECOVERED);
      assign class_fatal[source] = (source_class == CW_CLASS_FATAL);
    end
  endgenerate

  // every escalation cause also reports the escalation itself
  assign src_escalated = src_fault[CW_FAULT_RB_WINDOW] || src_fault[CW_FAULT_RB_LIMIT] ||
      src_fault[CW_FAULT_RB_MISMATCH];

  assign src_all = src_fault |
      ({{(CW_FAULT_SRC_W - 1) {1'b0}}, react_expire_q} << CW_FAULT_REACTION) |
      ({{(CW_FAULT_SRC_W - 1) {1'b0}}, flt_safe_req} << CW_FAULT_SAFE_REQ) |
      ({{(CW_FAULT_SRC_W - 1) {1'b0}}, src_escalated} << CW_FAULT_ESCALATED);

  // a new fault wins over a clear in the same cycle
  assign status_next = (flt_status & ~flt_clear) | src_all;
  assign src_fatal = src_all & class_fatal;

  // only tcm reports carry a tcm word address
  assign src_ecc = src_fault[CW_FAULT_TCM_CORR] || src_fault[CW_FAULT_TCM_UNCORR];
  assign src_bus = src_fault[CW_FAULT_BUS_TIMEOUT] || src_fault[CW_FAULT_BUS_ERROR];
  assign src_corr_count = src_fault[CW_FAULT_TCM_CORR] || src_fault[CW_FAULT_LOG_CORR];

  // both alarms in one cycle count twice
  assign src_alarm_any = src_fault[CW_FAULT_ALARM] || src_fault[CW_FAULT_ALARM_THIRD];
  assign alarm_count_sum = {1'b0, flt_alarm_count} +
      {{CW_REG_DATA_W{1'b0}}, src_fault[CW_FAULT_ALARM]} +
      {{CW_REG_DATA_W{1'b0}}, src_fault[CW_FAULT_ALARM_THIRD]};

  // a rollback and a forward recovery both start the reaction timer
  assign src_recovered_any = |(src_fault & class_recovered);

  assign flt_halt = safe_state;
  assign flt_quiesce = safe_state;

  // status, first fatal, counters and addresses
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      flt_status <= {CW_FAULT_SRC_W{1'b0}};
      flt_first <= {CW_FAULT_SRC_W{1'b0}};
      flt_alarm_count <= {CW_REG_DATA_W{1'b0}};
      flt_rollback_count <= {CW_REG_DATA_W{1'b0}};
      flt_corr_count <= {CW_REG_DATA_W{1'b0}};
      flt_ecc_addr <= {CW_ADDR_W{1'b0}};
      flt_bus_addr <= {CW_ADDR_W{1'b0}};
      fault_irq <= 1'b0;
      safe_state <= 1'b0;
    end else begin
      flt_status <= status_next;
      fault_irq <= ((|(status_next & class_corrected)) && cfg_irq_en[CW_IRQ_EN_CORRECTED]) ||
          ((|(status_next & class_recovered)) && cfg_irq_en[CW_IRQ_EN_RECOVERED]);

      if (|src_fatal) begin
        safe_state <= 1'b1;
        if (!safe_state) begin
          flt_first <= src_fatal;
        end
      end

      if (src_alarm_any) begin
        flt_alarm_count <= alarm_count_sum[CW_REG_DATA_W] ? {CW_REG_DATA_W{1'b1}} :
            alarm_count_sum[CW_REG_DATA_W-1:0];
      end
      if (src_fault[CW_FAULT_RECOVERED] && !(&flt_rollback_count)) begin
        flt_rollback_count <= flt_rollback_count + 1'b1;
      end
      if (src_corr_count && !(&flt_corr_count)) begin
        flt_corr_count <= flt_corr_count + 1'b1;
      end

      if (src_ecc) begin
        flt_ecc_addr <= src_ecc_addr;
      end
      if (src_bus) begin
        flt_bus_addr <= src_bus_addr;
      end
    end
  end

  // reaction timer, restarted by a recovered fault even in the cycle of an acknowledge
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      react_active_q <= 1'b0;
      react_left_q   <= {CW_REG_DATA_W{1'b0}};
      react_expire_q <= 1'b0;
    end else begin
      react_expire_q <= 1'b0;
      if (src_recovered_any && (!react_active_q || flt_ack)) begin
        react_active_q <= 1'b1;
        react_left_q   <= cfg_react_timeout;
      end else if (react_active_q) begin
        if (flt_ack) begin
          react_active_q <= 1'b0;
        end else if (react_left_q <= {{(CW_REG_DATA_W - 1) {1'b0}}, 1'b1}) begin
          react_active_q <= 1'b0;
          react_expire_q <= 1'b1;
        end else begin
          react_left_q <= react_left_q - 1'b1;
        end
      end
    end
  end

  // error pin, toggling while the island runs, held while it does not and low once it has failed
  assign errpin_count_next = errpin_count_q + 1'b1;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      errpin_count_q <= {CW_REG_DATA_W{1'b0}};
      err_pin <= 1'b0;
    end else if (safe_state) begin
      errpin_count_q <= {CW_REG_DATA_W{1'b0}};
      err_pin <= 1'b0;
    end else if (cfg_run) begin
      if (errpin_count_next >= cfg_errpin_period) begin
        errpin_count_q <= {CW_REG_DATA_W{1'b0}};
        err_pin <= !err_pin;
      end else begin
        errpin_count_q <= errpin_count_next;
      end
    end else begin
      errpin_count_q <= {CW_REG_DATA_W{1'b0}};
    end
  end

endmodule
