+define+CGHN_SLC_SETS=4096
+define+CGHN_SLC_WAYS=16
+define+CGHN_SLC_TRK_DEPTH=128
+define+CGHN_SLC_PARTITIONS=32
-f rtl/slc/cghn_slc.f
