-f rtl/core.f
-f rtl/tcm.f
-f rtl/bus.f
-f rtl/lockstep.f
-f rtl/recovery.f
rtl/cw_lockstep_pair.v
rtl/cw_tcm_pair.v
rtl/cw_bus_regs.v
rtl/cw_dcls_top.v
