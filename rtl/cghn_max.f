+define+CGHN_N_CLUSTERS=16
+define+CGHN_SF_SETS=4096
+define+CGHN_SF_WAYS=16
+define+CGHN_TRK_DEPTH=128
-f rtl/cghn.f
