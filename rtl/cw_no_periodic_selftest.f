+incdir+rtl/include
+define+CW_NO_PERIODIC_SELFTEST
-f rtl/island.f
