+define+CGHN_N_CLUSTERS=9
+define+CGHN_SF_SETS=1024
+define+CGHN_SF_WAYS=8
+define+CGHN_TRK_DEPTH=32
-f rtl/cghn.f
