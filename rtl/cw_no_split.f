+incdir+rtl/include
+define+CW_NO_SPLIT
-f rtl/core.f
-f rtl/tcm.f
-f rtl/bus.f
rtl/common/cw_rst_sync.v
rtl/lockstep/cw_skew.v
rtl/lockstep/cw_tap_fold.v
rtl/lockstep/cw_cmp_lane.v
rtl/lockstep/cw_cmp_selftest.v
rtl/lockstep/cw_cmp.v
rtl/lockstep/cw_cmp_pass.v
rtl/cw_dcls_top.v
