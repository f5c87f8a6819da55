-F ../bl2_core.f
+incdir+../include
