+incdir+rtl/include
rtl/common/cw_clk_gate.v
rtl/core/cw_core_rvc.v
rtl/core/cw_core_pmp.v
rtl/core/cw_core_mul.v
rtl/core/cw_core_div.v
rtl/core/cw_core_alu.v
rtl/core/cw_core_regfile.v
rtl/core/cw_core_decode.v
rtl/core/cw_core_exec.v
rtl/core/cw_core_fetch.v
rtl/core/cw_core_lsu.v
rtl/core/cw_core_csr.v
rtl/core/cw_core_ckpt.v
rtl/core/cw_core_ctrl.v
rtl/core/cw_core_mem.v
rtl/core/cw_core_wb.v
rtl/core/cw_core.v
