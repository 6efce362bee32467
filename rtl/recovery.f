+incdir+rtl/include
rtl/recovery/cw_recovery.v
