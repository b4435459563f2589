+define+CGHN_SLC_SETS=256
+define+CGHN_SLC_WAYS=4
+define+CGHN_SLC_TRK_DEPTH=16
+define+CGHN_SLC_PARTITIONS=2
-f rtl/slc/cghn_slc.f
