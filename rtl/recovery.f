+incdir+rtl/include
rtl/recovery/cw_ckpt_csr.v
rtl/recovery/cw_ckpt_shadow.v
rtl/recovery/cw_ckpt.v
rtl/recovery/cw_undo_log.v
rtl/recovery/cw_replay_log.v
rtl/recovery/cw_rb_ctl.v
rtl/recovery/cw_recovery.v
