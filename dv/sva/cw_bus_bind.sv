bind cw_gate cw_gate_chk u_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_split(cfg_split),
    .cmp_armed(cmp_armed),
    .cmp_alarm(cmp_alarm),
    .dev_req_valid(dev_req_valid),
    .dev_req_addr(dev_req_addr),
    .dev_req_size(dev_req_size),
    .dev_req_write(dev_req_write),
    .dev_req_wdata(dev_req_wdata),
    .dev_req_priv(dev_req_priv),
    .dev_rsp_valid(dev_rsp_valid),
    .gate_rsp_wait(gate_rsp_wait),
    .reg_req_valid(reg_req_valid),
    .reg_req_ready(reg_req_ready),
    .reg_req_addr(reg_req_addr),
    .reg_req_write(reg_req_write),
    .reg_req_wdata(reg_req_wdata),
    .reg_rsp_valid(reg_rsp_valid),
    .mst_req_valid(mst_req_valid),
    .mst_req_ready(mst_req_ready),
    .mst_req_addr(mst_req_addr),
    .mst_req_size(mst_req_size),
    .mst_req_write(mst_req_write),
    .mst_req_wdata(mst_req_wdata),
    .mst_req_priv(mst_req_priv),
    .mst_rsp_valid(mst_rsp_valid),
    .bus_stale_q(bus_stale_q)
);

bind cw_axi_master cw_axi_chk u_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mst_quiesce(mst_quiesce),
    .axi_awaddr(axi_awaddr),
    .axi_awsize(axi_awsize),
    .axi_awprot(axi_awprot),
    .axi_awid(axi_awid),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_wdata(axi_wdata),
    .axi_wstrb(axi_wstrb),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_bready(axi_bready),
    .axi_araddr(axi_araddr),
    .axi_arsize(axi_arsize),
    .axi_arprot(axi_arprot),
    .axi_arid(axi_arid),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_rready(axi_rready),
    .slot_busy_q(slot_busy_q)
);

bind cw_apb_slave cw_apb_chk u_apb_chk (
    .clk(clk),
    .por_n(por_n),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .cfg_run(cfg_run),
    .stat_init_done(stat_init_done),
    .win_req_valid(win_req_valid),
    .win_req_ready(win_req_ready),
    .win_req_write(win_req_write),
    .win_req_tcm(win_req_tcm),
    .win_req_addr(win_req_addr),
    .win_req_wdata(win_req_wdata),
    .win_req_strb(win_req_strb),
    .win_rsp_valid(win_rsp_valid)
);

bind cw_fault cw_fault_chk u_fault_chk (
    .clk(clk),
    .por_n(por_n),
    .src_fault(src_fault),
    .flt_status(flt_status),
    .flt_first(flt_first),
    .safe_state(safe_state),
    .err_pin(err_pin)
);

bind cw_wdg cw_wdg_chk u_wdg_chk (
    .clk(clk),
    .por_n(por_n),
    .cfg_run(cfg_run),
    .cfg_wdg_en(cfg_wdg_en),
    .wdg_fault(wdg_fault),
    .wdg_safe(wdg_safe)
);
