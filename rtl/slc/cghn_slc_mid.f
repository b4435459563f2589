+define+CGHN_SLC_SETS=2048
+define+CGHN_SLC_WAYS=8
+define+CGHN_SLC_TRK_DEPTH=64
+define+CGHN_SLC_PARTITIONS=8
-f rtl/slc/cghn_slc.f
