+incdir+rtl/include
-GASL_CONG=1
-GASL_FLOWLET=1
-f rtl/asl_sources.f
