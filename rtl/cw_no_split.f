+incdir+rtl/include
+define+CW_NO_SPLIT
-f rtl/island.f
