+define+CGHN_N_CLUSTERS=2
+define+CGHN_SF_SETS=256
+define+CGHN_SF_WAYS=4
+define+CGHN_TRK_DEPTH=16
-f rtl/cghn.f
