+incdir+rtl/include
+define+CW_NO_TRIPLE
-f rtl/island.f
