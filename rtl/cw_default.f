+incdir+rtl/include
-f rtl/island.f
