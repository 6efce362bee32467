+incdir+rtl/include
rtl/bus/cw_gate.v
rtl/bus/cw_gate_rec.v
rtl/bus/cw_axi_master.v
rtl/bus/cw_apb_slave.v
rtl/bus/cw_regs.v
rtl/bus/cw_fault.v
rtl/bus/cw_wdg.v
