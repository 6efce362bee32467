module cw_regs (
    clk,
    por_n,
    rst_n,
    apb_reg_valid,
    apb_reg_write,
    apb_reg_addr,
    apb_reg_wdata,
    apb_reg_strb,
    apb_reg_rdata,
    apb_reg_err,
    reg0_req_valid,
    reg0_req_ready,
    reg0_req_addr,
    reg0_req_write,
    reg0_req_wdata,
    reg0_rsp_valid,
    reg0_rsp_rdata,
    reg0_rsp_err,
    reg1_req_valid,
    reg1_req_ready,
    reg1_req_addr,
    reg1_req_write,
    reg1_req_wdata,
    reg1_rsp_valid,
    reg1_rsp_rdata,
    reg1_rsp_err,
    stat_init_done,
    stat_rollback,
    stat_replay,
    stat_safe_state,
    stat_selftest_busy,
    stat_ckpt_valid,
    stat_ckpt_hold,
    stat_recovery_valid,
    stat_recovery_cycles,
    stat_selftest_valid,
    stat_selftest_value,
    stat_forward,
    stat_forward_event,
    stat_forward_minority,
    stat_fallback_event,
    stat_forward_fallback,
    flt_status,
    flt_first,
    flt_alarm_count,
    flt_rollback_count,
    flt_corr_count,
    flt_ecc_addr,
    flt_bus_addr,
    flt_clear,
    flt_ack,
    flt_safe_req,
    wdg_kick,
    win_inject_clear,
    cfg_run,
    cfg_scrub_en,
    cfg_split,
    cfg_triple,
    cfg_locked,
    cfg_boot_addr,
    cfg_boot_addr1,
    cfg_debug_addr,
    cfg_ckpt_interval,
    cfg_bus_timeout,
    cfg_scrub_interval,
    cfg_wdg_en,
    cfg_wdg_min,
    cfg_wdg_max,
    cfg_react_timeout,
    cfg_errpin_period,
    cfg_irq_en,
    cfg_selftest_period,
    cfg_ecc_inject
);

  `include "cw_params.vh"
  `include "cw_regmap.vh"
  `include "cw_recovery.vh"
  `include "cw_fault.vh"

  localparam [CW_APB_STRB_W-1:0] STRB_FULL = 4'hf;

  input wire clk;
  input wire por_n;
  input wire rst_n;

  // apb side, decided in the setup cycle
  input wire apb_reg_valid;
  input wire apb_reg_write;
  input wire [CW_REG_OFFSET_W-1:0] apb_reg_addr;
  input wire [CW_REG_DATA_W-1:0] apb_reg_wdata;
  input wire [CW_APB_STRB_W-1:0] apb_reg_strb;
  output wire [CW_REG_DATA_W-1:0] apb_reg_rdata;
  output wire apb_reg_err;

  // core 0 gate
  input wire reg0_req_valid;
  output wire reg0_req_ready;
  input wire [CW_REG_OFFSET_W-1:0] reg0_req_addr;
  input wire reg0_req_write;
  input wire [CW_REG_DATA_W-1:0] reg0_req_wdata;
  output reg reg0_rsp_valid;
  output reg [CW_REG_DATA_W-1:0] reg0_rsp_rdata;
  output reg reg0_rsp_err;

  // core 1 gate, split mode
  input wire reg1_req_valid;
  output wire reg1_req_ready;
  input wire [CW_REG_OFFSET_W-1:0] reg1_req_addr;
  input wire reg1_req_write;
  input wire [CW_REG_DATA_W-1:0] reg1_req_wdata;
  output reg reg1_rsp_valid;
  output reg [CW_REG_DATA_W-1:0] reg1_rsp_rdata;
  output reg reg1_rsp_err;

  // status from the island
  input wire stat_init_done;
  input wire stat_rollback;
  input wire stat_replay;
  input wire stat_safe_state;
  input wire stat_selftest_busy;
  input wire stat_ckpt_valid;
  input wire stat_ckpt_hold;
  input wire stat_recovery_valid;
  input wire [CW_REG_DATA_W-1:0] stat_recovery_cycles;
  input wire stat_selftest_valid;
  input wire [CW_REG_DATA_W-1:0] stat_selftest_value;

  // forward recovery
  input wire stat_forward;
  input wire stat_forward_event;
  input wire [CW_FORWARD_MINORITY_W-1:0] stat_forward_minority;
  input wire stat_fallback_event;
  input wire [CW_FORWARD_FALLBACK_W-1:0] stat_forward_fallback;

  // fault collection
  input wire [CW_FAULT_SRC_W-1:0] flt_status;
  input wire [CW_FAULT_SRC_W-1:0] flt_first;
  input wire [CW_REG_DATA_W-1:0] flt_alarm_count;
  input wire [CW_REG_DATA_W-1:0] flt_rollback_count;
  input wire [CW_REG_DATA_W-1:0] flt_corr_count;
  input wire [CW_ADDR_W-1:0] flt_ecc_addr;
  input wire [CW_ADDR_W-1:0] flt_bus_addr;
  output wire [CW_FAULT_SRC_W-1:0] flt_clear;
  output reg flt_ack;
  output reg flt_safe_req;
  output reg wdg_kick;

  input wire win_inject_clear;

  // configuration
  output reg cfg_run;
  output reg cfg_scrub_en;
  output reg cfg_split;
  output reg cfg_triple;
  output reg cfg_locked;
  output reg [CW_ADDR_W-1:0] cfg_boot_addr;
  output reg [CW_ADDR_W-1:0] cfg_boot_addr1;
  output reg [CW_ADDR_W-1:0] cfg_debug_addr;
  output reg [CW_REG_DATA_W-1:0] cfg_ckpt_interval;
  output reg [CW_REG_DATA_W-1:0] cfg_bus_timeout;
  output reg [CW_REG_DATA_W-1:0] cfg_scrub_interval;
  output reg cfg_wdg_en;
  output reg [CW_REG_DATA_W-1:0] cfg_wdg_min;
  output reg [CW_REG_DATA_W-1:0] cfg_wdg_max;
  output reg [CW_REG_DATA_W-1:0] cfg_react_timeout;
  output reg [CW_REG_DATA_W-1:0] cfg_errpin_period;
  output reg [CW_IRQ_EN_W-1:0] cfg_irq_en;
  output reg [CW_REG_DATA_W-1:0] cfg_selftest_period;
  output reg [CW_INJECT_W-1:0] cfg_ecc_inject;

  reg lock_armed_q;
  reg [CW_REG_DATA_W-1:0] ckpt_count_q;
  reg [CW_REG_DATA_W-1:0] ckpt_hold_q;
  reg [CW_REG_DATA_W-1:0] run_cycles_q;
  reg [CW_REG_DATA_W-1:0] last_recovery_q;
  reg [CW_REG_DATA_W-1:0] selftest_status_q;
  reg core_prio_q;
  reg mode_triple_q;
  reg [CW_FORWARD_MINORITY_W-1:0] forward_minority_q;
  reg [CW_FORWARD_FALLBACK_W-1:0] forward_fallback_q;
  reg [CW_REG_DATA_W-1:0] forward_count_main_q;
  reg [CW_REG_DATA_W-1:0] forward_count_check_q;
  reg [CW_REG_DATA_W-1:0] forward_count_third_q;

  wire core_conflict;
  wire core0_grant;
  wire core1_grant;

  wire acc_valid;
  wire acc_write;
  wire [CW_REG_OFFSET_W-1:0] acc_addr;
  wire [CW_REG_DATA_W-1:0] acc_wdata;
  wire [CW_APB_STRB_W-1:0] acc_strb;
  wire acc_func;
  wire acc_do_write;

  reg [CW_REG_DATA_W-1:0] acc_rdata;
  reg acc_err;

  wire [CW_REG_DATA_W-1:0] build_value;
  wire [CW_REG_DATA_W-1:0] status_value;
  wire [CW_REG_DATA_W-1:0] mode_value;
  wire [CW_REG_DATA_W-1:0] forward_status_value;
  wire mode_both;
  wire mode_split_triple;
  wire mode_refused;

  // one access a cycle: apb first, then the gates in turn
  assign core_conflict = reg0_req_valid && reg1_req_valid && !apb_reg_valid;
  assign core0_grant = reg0_req_valid && !apb_reg_valid && !(core_conflict && core_prio_q);
  assign core1_grant = reg1_req_valid && !apb_reg_valid && !(core_conflict && !core_prio_q);
  assign reg0_req_ready = core0_grant;
  assign reg1_req_ready = core1_grant;

  assign acc_valid = apb_reg_valid || core0_grant || core1_grant;
  assign acc_write = apb_reg_valid ? apb_reg_write :
      (core1_grant ? reg1_req_write : reg0_req_write);
  assign acc_addr = apb_reg_valid ? apb_reg_addr : (core1_grant ? reg1_req_addr : reg0_req_addr);
  assign acc_wdata = apb_reg_valid ? apb_reg_wdata :
      (core1_grant ? reg1_req_wdata : reg0_req_wdata);
  assign acc_strb = apb_reg_valid ? apb_reg_strb : STRB_FULL;

  // functional registers refuse every access while their domain is in reset
  assign acc_func = rst_n;

  assign build_value[CW_BUILD_SPLIT] = (CW_HAS_SPLIT != 0);
  assign build_value[CW_BUILD_ROLLBACK] = (CW_HAS_ROLLBACK != 0);
  assign build_value[CW_BUILD_PERIODIC_SELFTEST] = (CW_HAS_PERIODIC_SELFTEST != 0);
  assign build_value[CW_BUILD_TRIPLE] = (CW_HAS_TRIPLE != 0);
  assign build_value[CW_REG_DATA_W-1:CW_BUILD_TRIPLE+1] =
      {(CW_REG_DATA_W - CW_BUILD_TRIPLE - 1) {1'b0}};

  assign status_value[CW_STATUS_INIT_DONE] = stat_init_done;
  assign status_value[CW_STATUS_RUN] = cfg_run;
  assign status_value[CW_STATUS_SPLIT] = cfg_split;
  assign status_value[CW_STATUS_ROLLBACK] = stat_rollback;
  assign status_value[CW_STATUS_REPLAY] = stat_replay;
  assign status_value[CW_STATUS_SAFE_STATE] = stat_safe_state;
  assign status_value[CW_STATUS_SELFTEST_BUSY] = stat_selftest_busy;
  assign status_value[CW_STATUS_LOCKED] = cfg_locked;
  assign status_value[CW_STATUS_TRIPLE] = cfg_triple;
  assign status_value[CW_STATUS_FORWARD] = stat_forward;
  assign status_value[CW_REG_DATA_W-1:CW_STATUS_FORWARD+1] =
      {(CW_REG_DATA_W - CW_STATUS_FORWARD - 1) {1'b0}};

  assign mode_value = {{(CW_REG_DATA_W - CW_MODE_W) {1'b0}}, mode_triple_q, cfg_split};
  assign mode_both = acc_wdata[CW_MODE_SPLIT] && acc_wdata[CW_MODE_TRIPLE];

  // split mode cannot be selected while triple-core mode is in effect
  assign mode_split_triple = acc_wdata[CW_MODE_SPLIT] && cfg_triple;
  assign mode_refused = mode_both || mode_split_triple;

  assign forward_status_value = {
    {(CW_REG_DATA_W - CW_FORWARD_FALLBACK_LSB - CW_FORWARD_FALLBACK_W) {1'b0}},
    forward_fallback_q,
    {(CW_FORWARD_FALLBACK_LSB - CW_FORWARD_MINORITY_W) {1'b0}},
    forward_minority_q
  };

  // read data and refusal
  always @(*) begin
    acc_rdata = {CW_REG_DATA_W{1'b0}};
    acc_err   = acc_write && (acc_strb != STRB_FULL);
    case (acc_addr)
      CW_REG_ID: begin
        acc_rdata = CW_ID_VALUE;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_BUILD: begin
        acc_rdata = build_value;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_LOCK: begin
        acc_rdata = {{(CW_REG_DATA_W - 1) {1'b0}}, cfg_locked};
      end
      CW_REG_CTRL: begin
        acc_rdata = {{(CW_REG_DATA_W - 2) {1'b0}}, cfg_scrub_en, cfg_run};
        acc_err = acc_err || !acc_func || (acc_write && acc_wdata[CW_CTRL_RUN] && !stat_init_done);
      end
      CW_REG_STATUS: begin
        acc_rdata = status_value;
        acc_err   = acc_err || !acc_func || acc_write;
      end
      CW_REG_MODE: begin
        acc_rdata = mode_value;
        acc_err   = acc_err || (acc_write && (cfg_locked || cfg_run || mode_refused));
      end
      CW_REG_BOOT_ADDR: begin
        acc_rdata = cfg_boot_addr;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_BOOT_ADDR1: begin
        acc_rdata = cfg_boot_addr1;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_DEBUG_ADDR: begin
        acc_rdata = cfg_debug_addr;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_CKPT_INTERVAL: begin
        acc_rdata = cfg_ckpt_interval;
        acc_err = acc_err || (acc_write && (cfg_locked ||
            (acc_wdata < CW_CKPT_INTERVAL_MIN) || (acc_wdata > CW_CKPT_INTERVAL_MAX)));
      end
      CW_REG_BUS_TIMEOUT: begin
        acc_rdata = cfg_bus_timeout;
        acc_err   = acc_err || (acc_write && (cfg_locked || (acc_wdata < CW_BUS_TIMEOUT_MIN)));
      end
      CW_REG_SCRUB_INTERVAL: begin
        acc_rdata = cfg_scrub_interval;
        acc_err   = acc_err || !acc_func;
      end
      CW_REG_WDG_CTRL: begin
        acc_rdata = {{(CW_REG_DATA_W - 1) {1'b0}}, cfg_wdg_en};
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_WDG_MIN: begin
        acc_rdata = cfg_wdg_min;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_WDG_MAX: begin
        acc_rdata = cfg_wdg_max;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_WDG_KICK: begin
        acc_rdata = {CW_REG_DATA_W{1'b0}};
      end
      CW_REG_REACT_TIMEOUT: begin
        acc_rdata = cfg_react_timeout;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_ERRPIN_PERIOD: begin
        acc_rdata = cfg_errpin_period;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_FAULT_IRQ_EN: begin
        acc_rdata = {{(CW_REG_DATA_W - CW_IRQ_EN_W) {1'b0}}, cfg_irq_en};
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_FAULT_STATUS: begin
        acc_rdata = {{(CW_REG_DATA_W - CW_FAULT_SRC_W) {1'b0}}, flt_status};
      end
      CW_REG_FAULT_ACK: begin
        acc_rdata = {CW_REG_DATA_W{1'b0}};
      end
      CW_REG_FAULT_FIRST: begin
        acc_rdata = {{(CW_REG_DATA_W - CW_FAULT_SRC_W) {1'b0}}, flt_first};
        acc_err   = acc_err || acc_write;
      end
      CW_REG_ALARM_COUNT: begin
        acc_rdata = flt_alarm_count;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_ROLLBACK_COUNT: begin
        acc_rdata = flt_rollback_count;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_CORR_COUNT: begin
        acc_rdata = flt_corr_count;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_ECC_ADDR: begin
        acc_rdata = flt_ecc_addr;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_BUS_ERR_ADDR: begin
        acc_rdata = flt_bus_addr;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_CKPT_COUNT: begin
        acc_rdata = ckpt_count_q;
        acc_err   = acc_err || !acc_func || acc_write;
      end
      CW_REG_CKPT_HOLD: begin
        acc_rdata = ckpt_hold_q;
        acc_err   = acc_err || !acc_func || acc_write;
      end
      CW_REG_RUN_CYCLES: begin
        acc_rdata = run_cycles_q;
        acc_err   = acc_err || !acc_func || acc_write;
      end
      CW_REG_LAST_RECOVERY: begin
        acc_rdata = last_recovery_q;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_SELFTEST_STATUS: begin
        acc_rdata = selftest_status_q;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_SELFTEST_PERIOD: begin
        acc_rdata = cfg_selftest_period;
        acc_err   = acc_err || (acc_write && cfg_locked);
      end
      CW_REG_ECC_INJECT: begin
        acc_rdata = {{(CW_REG_DATA_W - CW_INJECT_W) {1'b0}}, cfg_ecc_inject};
        acc_err   = acc_err || !acc_func || (acc_write && cfg_locked);
      end
      CW_REG_SAFE_REQ: begin
        acc_rdata = {CW_REG_DATA_W{1'b0}};
      end
      CW_REG_FORWARD_STATUS: begin
        acc_rdata = forward_status_value;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_FORWARD_COUNT_MAIN: begin
        acc_rdata = forward_count_main_q;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_FORWARD_COUNT_CHECK: begin
        acc_rdata = forward_count_check_q;
        acc_err   = acc_err || acc_write;
      end
      CW_REG_FORWARD_COUNT_THIRD: begin
        acc_rdata = forward_count_third_q;
        acc_err   = acc_err || acc_write;
      end
      default: begin
        acc_err = 1'b1;
      end
    endcase
  end

  assign apb_reg_rdata = acc_err ? {CW_REG_DATA_W{1'b0}} : acc_rdata;
  assign apb_reg_err = acc_err;
  assign acc_do_write = acc_valid && acc_write && !acc_err;

  // the clear reaches fault collection in the write cycle, so a report in that cycle wins and
  // a core access served one cycle later sees the cleared bits
  assign flt_clear = (acc_do_write && (acc_addr == CW_REG_FAULT_STATUS)) ?
      acc_wdata[CW_FAULT_SRC_W-1:0] : {CW_FAULT_SRC_W{1'b0}};

  // gate responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_prio_q <= 1'b0;
      reg0_rsp_valid <= 1'b0;
      reg0_rsp_rdata <= {CW_REG_DATA_W{1'b0}};
      reg0_rsp_err <= 1'b0;
      reg1_rsp_valid <= 1'b0;
      reg1_rsp_rdata <= {CW_REG_DATA_W{1'b0}};
      reg1_rsp_err <= 1'b0;
    end else begin
      if (core_conflict) begin
        core_prio_q <= !core_prio_q;
      end
      reg0_rsp_valid <= core0_grant;
      reg0_rsp_rdata <= (core0_grant && !acc_err) ? acc_rdata : {CW_REG_DATA_W{1'b0}};
      reg0_rsp_err   <= core0_grant && acc_err;
      reg1_rsp_valid <= core1_grant;
      reg1_rsp_rdata <= (core1_grant && !acc_err) ? acc_rdata : {CW_REG_DATA_W{1'b0}};
      reg1_rsp_err   <= core1_grant && acc_err;
    end
  end

  // power-on domain
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      lock_armed_q <= 1'b0;
      cfg_locked <= 1'b0;
      cfg_split <= 1'b0;
      mode_triple_q <= 1'b0;
      cfg_triple <= 1'b0;
      cfg_boot_addr <= CW_BOOT_ADDR_RESET;
      cfg_boot_addr1 <= CW_BOOT_ADDR1_RESET;
      cfg_debug_addr <= CW_DEBUG_ADDR_RESET;
      cfg_ckpt_interval <= CW_CKPT_INTERVAL_RESET;
      cfg_bus_timeout <= CW_BUS_TIMEOUT_RESET;
      cfg_wdg_en <= 1'b0;
      cfg_wdg_min <= CW_WDG_MIN_RESET;
      cfg_wdg_max <= CW_WDG_MAX_RESET;
      cfg_react_timeout <= CW_REACT_TIMEOUT_RESET;
      cfg_errpin_period <= CW_ERRPIN_PERIOD_RESET;
      cfg_irq_en <= {CW_IRQ_EN_W{1'b0}};
      cfg_selftest_period <= CW_SELFTEST_PERIOD_RESET;
      last_recovery_q <= {CW_REG_DATA_W{1'b0}};
      selftest_status_q <= {CW_REG_DATA_W{1'b0}};
      flt_ack <= 1'b0;
      flt_safe_req <= 1'b0;
      wdg_kick <= 1'b0;
    end else begin
      flt_ack <= 1'b0;
      flt_safe_req <= 1'b0;
      wdg_kick <= 1'b0;

      if (stat_recovery_valid) begin
        last_recovery_q <= stat_recovery_cycles;
      end
      if (stat_selftest_valid) begin
        selftest_status_q <= stat_selftest_value;
      end

      // the third core matches the main core only when it leaves reset four cycles after it, so
      // the mode in effect follows MODE.TRIPLE only while the functional domain is in reset
      if (!acc_func) begin
        cfg_triple <= mode_triple_q;
      end

      // lock keys must be the two writes in a row, any other write disarms
      if (acc_valid && acc_write) begin
        lock_armed_q <= (acc_addr == CW_REG_LOCK) && (acc_wdata == CW_LOCK_KEY1) && !acc_err;
        if ((acc_addr == CW_REG_LOCK) && (acc_wdata == CW_LOCK_KEY2) && lock_armed_q &&
            !acc_err) begin
          cfg_locked <= 1'b1;
        end
      end

      if (acc_do_write) begin
        case (acc_addr)
          CW_REG_MODE: begin
            cfg_split <= acc_wdata[CW_MODE_SPLIT] && (CW_HAS_SPLIT != 0);
            mode_triple_q <= acc_wdata[CW_MODE_TRIPLE] && (CW_HAS_TRIPLE != 0);
          end
          CW_REG_BOOT_ADDR: cfg_boot_addr <= {acc_wdata[CW_ADDR_W-1:1], 1'b0};
          CW_REG_BOOT_ADDR1: cfg_boot_addr1 <= {acc_wdata[CW_ADDR_W-1:1], 1'b0};
          CW_REG_DEBUG_ADDR: cfg_debug_addr <= {acc_wdata[CW_ADDR_W-1:1], 1'b0};
          CW_REG_CKPT_INTERVAL: cfg_ckpt_interval <= acc_wdata;
          CW_REG_BUS_TIMEOUT: cfg_bus_timeout <= acc_wdata;
          CW_REG_WDG_CTRL: cfg_wdg_en <= acc_wdata[0];
          CW_REG_WDG_MIN: cfg_wdg_min <= acc_wdata;
          CW_REG_WDG_MAX: cfg_wdg_max <= acc_wdata;
          CW_REG_WDG_KICK: wdg_kick <= (acc_wdata == CW_WDG_KICK_KEY);
          CW_REG_REACT_TIMEOUT: cfg_react_timeout <= acc_wdata;
          CW_REG_ERRPIN_PERIOD: cfg_errpin_period <= acc_wdata;
          CW_REG_FAULT_IRQ_EN: cfg_irq_en <= acc_wdata[CW_IRQ_EN_W-1:0];
          CW_REG_FAULT_ACK: flt_ack <= 1'b1;
          CW_REG_SELFTEST_PERIOD: cfg_selftest_period <= acc_wdata;
          CW_REG_SAFE_REQ: flt_safe_req <= (acc_wdata == CW_SAFE_REQ_KEY);
          default: begin
          end
        endcase
      end
    end
  end

  // forward recovery status and counters
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      forward_minority_q <= CW_MINORITY_NONE;
      forward_fallback_q <= CW_FALLBACK_NONE;
      forward_count_main_q <= {CW_REG_DATA_W{1'b0}};
      forward_count_check_q <= {CW_REG_DATA_W{1'b0}};
      forward_count_third_q <= {CW_REG_DATA_W{1'b0}};
    end else begin
      if (stat_forward_event) begin
        forward_minority_q <= stat_forward_minority;
      end
      if (stat_fallback_event) begin
        forward_fallback_q <= stat_forward_fallback;
      end

      if (stat_forward_event && (stat_forward_minority == CW_MINORITY_MAIN) &&
          !(&forward_count_main_q)) begin
        forward_count_main_q <= forward_count_main_q + 1'b1;
      end
      if (stat_forward_event && (stat_forward_minority == CW_MINORITY_CHECK) &&
          !(&forward_count_check_q)) begin
        forward_count_check_q <= forward_count_check_q + 1'b1;
      end
      if (stat_forward_event && (stat_forward_minority == CW_MINORITY_THIRD) &&
          !(&forward_count_third_q)) begin
        forward_count_third_q <= forward_count_third_q + 1'b1;
      end
    end
  end

  // functional domain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_run <= 1'b0;
      cfg_scrub_en <= 1'b0;
      cfg_scrub_interval <= CW_SCRUB_INTERVAL_RESET;
      cfg_ecc_inject <= {CW_INJECT_W{1'b0}};
      ckpt_count_q <= {CW_REG_DATA_W{1'b0}};
      ckpt_hold_q <= {CW_REG_DATA_W{1'b0}};
      run_cycles_q <= {CW_REG_DATA_W{1'b0}};
    end else begin
      if (stat_ckpt_valid) begin
        ckpt_count_q <= ckpt_count_q + 1'b1;
      end
      if (stat_ckpt_hold) begin
        ckpt_hold_q <= ckpt_hold_q + 1'b1;
      end
      if (cfg_run) begin
        run_cycles_q <= run_cycles_q + 1'b1;
      end

      // a register write wins over the window taking the injection in the same cycle
      if (win_inject_clear) begin
        cfg_ecc_inject <= {CW_INJECT_W{1'b0}};
      end

      if (acc_do_write) begin
        case (acc_addr)
          CW_REG_CTRL: begin
            cfg_run <= cfg_run || acc_wdata[CW_CTRL_RUN];
            cfg_scrub_en <= acc_wdata[CW_CTRL_SCRUB_EN];
          end
          CW_REG_SCRUB_INTERVAL: cfg_scrub_interval <= acc_wdata;
          CW_REG_ECC_INJECT: cfg_ecc_inject <= acc_wdata[CW_INJECT_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

endmodule
