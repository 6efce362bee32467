+incdir+rtl/include
rtl/common/cw_rst_sync.v
rtl/common/cw_sync.v
rtl/lockstep/cw_skew.v
rtl/lockstep/cw_skew_bank.v
rtl/lockstep/cw_tap_fold.v
rtl/lockstep/cw_cmp_lane.v
rtl/lockstep/cw_cmp_selftest.v
rtl/lockstep/cw_cmp.v
rtl/lockstep/cw_cmp_pass.v
