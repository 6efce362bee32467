module cw_top_chk (
    clk,
    por_rst_n,
    func_quiesce,
    func_rst_n,
    cfg_split,
    main_dev_req_valid,
    main_dev_rsp_valid,
    main_dmem_req_valid,
    main_dmem_req_region,
    main_ctl_halt,
    main_imem_req_valid,
    main_imem_req_ready,
    main_imem_rsp_valid,
    main_dmem_req_ready,
    main_dmem_req_write,
    main_dmem_req_amo,
    main_dmem_rsp_valid,
    check_imem_req_valid,
    check_imem_req_ready,
    check_imem_rsp_valid,
    check_dmem_req_valid,
    check_dmem_req_ready,
    check_dmem_req_write,
    check_dmem_req_amo,
    check_dmem_rsp_valid,
    rb_flush,
    check_ctl_flush,
    check_ctl_freeze,
    rb_halt,
    stat_rollback,
    core_parked,
    flt_rb_interrupted,
    itcm_data_req_valid,
    dtcm_data_req_valid,
    itcm_data_rsp_valid,
    dtcm_data_rsp_valid,
    cmp_armed,
    cmp_alarm,
    cmp_alarm_event,
    gate_reg_req_valid,
    gate_mst_req_valid,
    flt_status,
    safe_state,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  `include "cw_fault.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_COMPARE = CW_SKEW_CYCLES;
  localparam [AGE_W-1:0] AGE_ALARM = CW_ALARM_LATENCY;

  input wire clk;
  input wire por_rst_n;
  input wire func_quiesce;
  // disable iff reads the reset as a level
  /* verilator lint_off SYNCASYNCNET */
  input wire func_rst_n;
  input wire cfg_split;
  /* verilator lint_on SYNCASYNCNET */
  input wire main_dev_req_valid;
  input wire main_dev_rsp_valid;
  input wire main_dmem_req_valid;
  input wire [CW_ADDR_W-CW_TCM_OFFSET_W-1:0] main_dmem_req_region;
  input wire main_ctl_halt;
  input wire main_imem_req_valid;
  input wire main_imem_req_ready;
  input wire main_imem_rsp_valid;
  input wire main_dmem_req_ready;
  input wire main_dmem_req_write;
  input wire [CW_AMO_OP_W-1:0] main_dmem_req_amo;
  input wire main_dmem_rsp_valid;
  input wire check_imem_req_valid;
  input wire check_imem_req_ready;
  input wire check_imem_rsp_valid;
  input wire check_dmem_req_valid;
  input wire check_dmem_req_ready;
  input wire check_dmem_req_write;
  input wire [CW_AMO_OP_W-1:0] check_dmem_req_amo;
  input wire check_dmem_rsp_valid;
  input wire rb_flush;
  input wire check_ctl_flush;
  input wire check_ctl_freeze;
  input wire rb_halt;
  input wire stat_rollback;
  input wire core_parked;
  input wire flt_rb_interrupted;
  input wire itcm_data_req_valid;
  input wire dtcm_data_req_valid;
  input wire itcm_data_rsp_valid;
  input wire dtcm_data_rsp_valid;
  input wire cmp_armed;
  input wire cmp_alarm;
  input wire cmp_alarm_event;
  input wire gate_reg_req_valid;
  input wire gate_mst_req_valid;
  input wire [CW_FAULT_SRC_W-1:0] flt_status;
  input wire safe_state;
  input wire axi_awvalid;
  input wire axi_wvalid;
  input wire axi_bready;
  input wire axi_arvalid;
  input wire axi_rready;

  // own record of the device request and of its compare
  reg chk_presented_q;
  reg [AGE_W-1:0] chk_age_q;
  reg chk_armed_q;
  reg chk_passed_q;
  reg chk_awvalid_q;
  reg chk_arvalid_q;
  wire chk_passed;

  always @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      chk_presented_q <= 1'b0;
      chk_age_q <= '0;
      chk_armed_q <= 1'b0;
      chk_passed_q <= 1'b0;
      chk_awvalid_q <= 1'b0;
      chk_arvalid_q <= 1'b0;
    end else begin
      chk_awvalid_q <= axi_awvalid;
      chk_arvalid_q <= axi_arvalid;
      if (!main_dev_req_valid || main_dev_rsp_valid) begin
        chk_presented_q <= 1'b0;
        chk_passed_q <= 1'b0;
        chk_age_q <= '0;
      end else begin
        chk_presented_q <= 1'b1;
        if (chk_age_q != AGE_ALARM) begin
          chk_age_q <= chk_age_q + 1'b1;
        end
        if (chk_age_q == AGE_COMPARE) begin
          chk_armed_q <= cmp_armed;
        end
        if (chk_passed) begin
          chk_passed_q <= 1'b1;
        end
      end
    end
  end

  assign chk_passed = chk_passed_q || (chk_presented_q && (chk_age_q == AGE_ALARM) && chk_armed_q && !cmp_alarm);

  // tcm accesses accepted and not yet answered, for each port of each core
  localparam OPEN_W = 3;
  localparam [OPEN_W-1:0] OPEN_ONE = 1;

  // loads and amos are answered, a plain store is done with its merge write two cycles after
  // it was accepted
  wire chk_main_answered = !main_dmem_req_write || (main_dmem_req_amo != CW_AMO_NONE);
  wire chk_check_answered = !check_dmem_req_write || (check_dmem_req_amo != CW_AMO_NONE);
  wire chk_main_store_now = main_dmem_req_valid && main_dmem_req_ready && !chk_main_answered;
  wire chk_check_store_now = check_dmem_req_valid && check_dmem_req_ready && !chk_check_answered &&
      !check_ctl_freeze;
  reg chk_main_store_q;
  reg chk_check_store_q;
  wire chk_main_store = chk_main_store_now || chk_main_store_q;
  wire chk_check_store = chk_check_store_now || chk_check_store_q;

  reg [OPEN_W-1:0] chk_main_fetch_open_q;
  reg [OPEN_W-1:0] chk_main_data_open_q;
  reg [OPEN_W-1:0] chk_check_fetch_open_q;
  reg [OPEN_W-1:0] chk_check_data_open_q;
  wire [OPEN_W-1:0] chk_main_fetch_open = chk_main_fetch_open_q +
      (main_imem_req_valid && main_imem_req_ready ? OPEN_ONE : '0) - (main_imem_rsp_valid ? OPEN_ONE : '0);
  wire [OPEN_W-1:0] chk_main_data_open = chk_main_data_open_q +
      (main_dmem_req_valid && main_dmem_req_ready && chk_main_answered ? OPEN_ONE : '0) -
      (main_dmem_rsp_valid ? OPEN_ONE : '0);
  // A frozen checker takes no request and loses the responses of its frozen cycles, so its counts
  // are void from a freeze until its flush, which clears them. Its inputs are the main core's,
  // which has nothing outstanding at its own flush, so no response reaches it after that.
  reg chk_check_frozen_q;
  wire chk_check_taken = !check_ctl_freeze;
  wire [OPEN_W-1:0] chk_check_fetch_open = chk_check_fetch_open_q +
      (check_imem_req_valid && check_imem_req_ready && chk_check_taken ? OPEN_ONE : '0) -
      (check_imem_rsp_valid && chk_check_taken ? OPEN_ONE : '0);
  wire [OPEN_W-1:0] chk_check_data_open = chk_check_data_open_q +
      (check_dmem_req_valid && check_dmem_req_ready && chk_check_answered && chk_check_taken ?
       OPEN_ONE : '0) - (check_dmem_rsp_valid && chk_check_taken ? OPEN_ONE : '0);
  wire chk_check_clear = check_ctl_flush && chk_check_frozen_q;

  always @(posedge clk or negedge func_rst_n) begin
    if (!func_rst_n) begin
      chk_main_fetch_open_q  <= '0;
      chk_main_data_open_q   <= '0;
      chk_check_fetch_open_q <= '0;
      chk_check_data_open_q  <= '0;
      chk_main_store_q       <= 1'b0;
      chk_check_store_q      <= 1'b0;
      chk_check_frozen_q     <= 1'b0;
    end else begin
      chk_main_fetch_open_q  <= chk_main_fetch_open;
      chk_main_data_open_q   <= chk_main_data_open;
      chk_check_fetch_open_q <= chk_check_clear ? '0 : chk_check_fetch_open;
      chk_check_data_open_q  <= chk_check_clear ? '0 : chk_check_data_open;
      chk_main_store_q       <= chk_main_store_now;
      chk_check_store_q      <= chk_check_store_now && !chk_check_clear;
      chk_check_frozen_q     <= check_ctl_freeze || (chk_check_frozen_q && !check_ctl_flush);
    end
  end

  // the rollback flush goes out with no tcm access of either core outstanding, because the
  // forced flush after seven halted cycles does not wait for one
  a_flush_tcm_idle :
  assert property (@(posedge clk) disable iff (!func_rst_n || cfg_split)
      !(rb_flush && ((chk_main_fetch_open != '0) || (chk_main_data_open != '0) || chk_main_store)) &&
      !(check_ctl_flush && !chk_check_frozen_q && ((chk_check_fetch_open != '0) ||
        (chk_check_data_open != '0) || chk_check_store)));

  // nothing leaves the island before its compare has passed
  a_ar_after_compare :
  assert property (@(posedge clk) disable iff (!func_rst_n || cfg_split) axi_arvalid && !chk_arvalid_q |-> chk_passed);

  a_aw_after_compare :
  assert property (@(posedge clk) disable iff (!func_rst_n || cfg_split) axi_awvalid && !chk_awvalid_q |-> chk_passed);

  a_reg_after_compare :
  assert property (@(posedge clk) disable iff (!func_rst_n || cfg_split) gate_reg_req_valid |-> chk_passed);

  // no valid and no ready on axi in reset
  a_axi_quiet_in_reset :
  assert property (@(posedge clk)
      !func_rst_n |-> !(axi_awvalid || axi_wvalid || axi_arvalid || axi_bready || axi_rready));

  // tcm data ports follow the main core's request and address alone
  a_tcm_from_main :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      (itcm_data_req_valid || dtcm_data_req_valid) == main_dmem_req_valid);

  a_tcm_exclusive :
  assert property (@(posedge clk) disable iff (!func_rst_n) !(itcm_data_req_valid && dtcm_data_req_valid));

  a_dtcm_address :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      dtcm_data_req_valid |-> main_dmem_req_region ==
          CW_DTCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W]);

  a_itcm_address :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      itcm_data_req_valid |-> main_dmem_req_region ==
          CW_ITCM_BASE[CW_ADDR_W-1:CW_TCM_OFFSET_W]);

  a_tcm_responses_apart :
  assert property (@(posedge clk) disable iff (!func_rst_n) !(itcm_data_rsp_valid && dtcm_data_rsp_valid));

  // reset wrapper: the functional reset asserts only after a quiesce cycle
  a_quiesce_before_reset :
  assert property (@(posedge clk) disable iff (!por_rst_n) $past(
      func_rst_n
  ) && !func_rst_n |-> $past(
      func_quiesce
  ));

  a_quiesce_in_reset :
  assert property (@(posedge clk) !func_rst_n |-> func_quiesce);

  // every alarm is reported in the next cycle; without the rollback path it is fatal at once,
  // with status, safe state and halted cores, and with it ALARM_FATAL is never set
  a_alarm_reported :
  assert property (@(posedge clk) disable iff (!por_rst_n) $past(
      cmp_alarm_event && !func_quiesce && func_rst_n
  ) |-> flt_status[CW_FAULT_ALARM]);

  generate
    if (CW_HAS_ROLLBACK == 0) begin : g_alarm_fatal
      a_alarm_fatal :
      assert property (@(posedge clk) disable iff (!por_rst_n) $past(
          cmp_alarm_event && !func_quiesce && func_rst_n
      ) |-> flt_status[CW_FAULT_ALARM_FATAL] && safe_state);
    end else begin : g_alarm_recovers
      a_alarm_not_fatal :
      assert property (@(posedge clk) disable iff (!por_rst_n) !flt_status[CW_FAULT_ALARM_FATAL]);
    end
  endgenerate

  // the rollback controller's halt reaches the main core
  a_rollback_halts :
  assert property (@(posedge clk) disable iff (!func_rst_n) rb_halt |-> main_ctl_halt);

  // nothing is compared before the resume, so a device access held by the halted core must be
  // parked for the flush rather than left waiting at the gate
  a_rollback_access_parked :
  assert property (@(posedge clk) disable iff (!func_rst_n)
      stat_rollback && rb_halt && main_dev_req_valid && !main_dev_rsp_valid && $past(
      main_dev_req_valid && !main_dev_rsp_valid
  ) |-> core_parked);

  // an interrupted rollback is recorded even while the functional domain is in reset
  a_interrupted_recorded :
  assert property (@(posedge clk) disable iff (!por_rst_n)
      flt_rb_interrupted |=> flt_status[CW_FAULT_RB_INTERRUPTED]);

  a_safe_state_halts :
  assert property (@(posedge clk) disable iff (!func_rst_n) safe_state |-> main_ctl_halt);

  // from the first safe-state cycle the gate commits nothing and the master grants nothing
  a_safe_state_no_issue :
  assert property (@(posedge clk) disable iff (!func_rst_n) safe_state |=> !$rose(
      gate_reg_req_valid
  ) && !$rose(
      gate_mst_req_valid
  ) && !$rose(
      axi_arvalid
  ) && !$rose(
      axi_awvalid
  ));

endmodule

bind cw_dcls_top cw_top_chk u_top_chk (
    .clk                 (clk),
    .por_rst_n           (por_rst_n),
    .func_quiesce        (func_quiesce),
    .func_rst_n          (func_rst_n),
    .cfg_split           (cfg_split),
    .main_dev_req_valid  (main_dev_req_valid),
    .main_dev_rsp_valid  (main_dev_rsp_valid),
    .main_dmem_req_valid (main_dmem_req_valid),
    .main_dmem_req_region(main_dmem_req_addr[CW_ADDR_W-1:CW_TCM_OFFSET_W]),
    .main_ctl_halt       (main_ctl_halt),
    .main_imem_req_valid (main_imem_req_valid),
    .main_imem_req_ready (main_imem_req_ready),
    .main_imem_rsp_valid (main_imem_rsp_valid),
    .main_dmem_req_ready (main_dmem_req_ready),
    .main_dmem_req_write (main_dmem_req_write),
    .main_dmem_req_amo   (main_dmem_req_amo),
    .main_dmem_rsp_valid (main_dmem_rsp_valid),
    .check_imem_req_valid(u_pair.check_imem_req_valid),
    .check_imem_req_ready(u_pair.check_imem_req_ready),
    .check_imem_rsp_valid(u_pair.check_imem_rsp_valid),
    .check_dmem_req_valid(u_pair.check_dmem_req_valid),
    .check_dmem_req_ready(u_pair.check_dmem_req_ready),
    .check_dmem_req_write(u_pair.check_dmem_req_write),
    .check_dmem_req_amo  (u_pair.check_dmem_req_amo),
    .check_dmem_rsp_valid(u_pair.check_dmem_rsp_valid),
    .rb_flush            (rb_flush),
    .check_ctl_flush     (u_pair.check_ctl_flush),
    .check_ctl_freeze    (u_pair.check_ctl_freeze),
    .rb_halt             (rb_halt),
    .stat_rollback       (stat_rollback),
    .core_parked         (core_parked),
    .flt_rb_interrupted  (flt_rb_interrupted),
    .itcm_data_req_valid (u_mem.itcm_data_req_valid),
    .dtcm_data_req_valid (u_mem.dtcm_data_req_valid),
    .itcm_data_rsp_valid (u_mem.itcm_data_rsp_valid),
    .dtcm_data_rsp_valid (u_mem.dtcm_data_rsp_valid),
    .cmp_armed           (u_pair.cmp_armed),
    .cmp_alarm           (cmp_alarm),
    .cmp_alarm_event     (cmp_alarm_event),
    .gate_reg_req_valid  (u_bus.gate_reg_req_valid),
    .gate_mst_req_valid  (u_bus.gate_mst_req_valid),
    .flt_status          (u_bus.flt_status),
    .safe_state          (safe_state),
    .axi_awvalid         (axi_awvalid),
    .axi_wvalid          (axi_wvalid),
    .axi_bready          (axi_bready),
    .axi_arvalid         (axi_arvalid),
    .axi_rready          (axi_rready)
);

module cw_pair_chk (
    clk,
    rst_n,
    check_rst_n,
    main_in_bus,
    check_in_bus,
    main_out_bus,
    main_out_d2,
    main_irq_ext,
    main_irq_timer,
    main_irq_soft,
    main_debug_req,
    main_restore_valid,
    check_restore_valid,
    rb_irq_holdoff,
    restore_uncorr_main,
    restore_uncorr_check
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter CORE_IN_W = 1;
  parameter MAIN_OUT_W = 1;

  input wire clk;
  // disable iff reads the reset as a level
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire check_rst_n;
  input wire [CORE_IN_W-1:0] main_in_bus;
  input wire [CORE_IN_W-1:0] check_in_bus;
  input wire [MAIN_OUT_W-1:0] main_out_bus;
  input wire [MAIN_OUT_W-1:0] main_out_d2;
  input wire main_irq_ext;
  input wire main_irq_timer;
  input wire main_irq_soft;
  input wire main_debug_req;
  input wire main_restore_valid;
  input wire check_restore_valid;
  input wire rb_irq_holdoff;
  input wire restore_uncorr_main;
  input wire restore_uncorr_check;

  // own count of the skew filling after reset
  reg [CW_SKEW_CYCLES-1:0] chk_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fill_q <= '0;
    end else begin
      chk_fill_q <= {chk_fill_q[CW_SKEW_CYCLES-2:0], 1'b1};
    end
  end

  // the checker sees every main input and the comparator every main output two cycles late
  a_checker_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fill_q[CW_SKEW_CYCLES-1] |-> check_in_bus == $past(
      main_in_bus, CW_SKEW_CYCLES
  ));

  a_main_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fill_q[CW_SKEW_CYCLES-1] |-> main_out_d2 == $past(
      main_out_bus, CW_SKEW_CYCLES
  ));

  a_checker_reset :
  assert property (@(posedge clk) disable iff (!rst_n) check_rst_n == chk_fill_q[CW_SKEW_CYCLES-1]);

  // live interrupts and debug request are held off from the main core, and so from the checker
  a_holdoff_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_irq_holdoff |-> !(main_irq_ext || main_irq_timer || main_irq_soft || main_debug_req));

  // restore decode errors are flagged only for a restore word of the same core
  a_restore_uncorr_main :
  assert property (@(posedge clk) disable iff (!rst_n) restore_uncorr_main |-> main_restore_valid);

  a_restore_uncorr_check :
  assert property (@(posedge clk) disable iff (!rst_n) restore_uncorr_check |-> check_restore_valid);

endmodule

bind cw_lockstep_pair cw_pair_chk #(
    .CORE_IN_W (CORE_IN_W),
    .MAIN_OUT_W(MAIN_OUT_W)
) u_pair_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .check_rst_n         (check_rst_n),
    .main_in_bus         (main_in_bus),
    .check_in_bus        (check_in_bus),
    .main_out_bus        (main_out_bus),
    .main_out_d2         (main_out_d2),
    .main_irq_ext        (main_irq_ext),
    .main_irq_timer      (main_irq_timer),
    .main_irq_soft       (main_irq_soft),
    .main_debug_req      (main_debug_req),
    .main_restore_valid  (main_restore_valid),
    .check_restore_valid (check_restore_valid),
    .rb_irq_holdoff      (rb_irq_holdoff),
    .restore_uncorr_main (restore_uncorr_main),
    .restore_uncorr_check(restore_uncorr_check)
);
