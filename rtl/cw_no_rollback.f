+incdir+rtl/include
+define+CW_NO_ROLLBACK
-f rtl/island.f
