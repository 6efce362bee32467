+incdir+rtl/include
rtl/common/cw_ram_sp.v
rtl/common/cw_secded_enc.v
rtl/common/cw_secded_dec.v
rtl/tcm/cw_tcm_amo.v
rtl/tcm/cw_tcm_arb.v
rtl/tcm/cw_tcm_bank.v
rtl/tcm/cw_tcm_data.v
rtl/tcm/cw_tcm_fetch.v
rtl/tcm/cw_tcm_init.v
rtl/tcm/cw_tcm_read.v
rtl/tcm/cw_tcm_scrub.v
rtl/tcm/cw_tcm_win.v
rtl/tcm/cw_tcm.v
