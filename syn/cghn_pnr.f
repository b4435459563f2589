// ============================================================================
// cghn_pnr.f : default build with a 16-entry tracker for layout
// ============================================================================
+define+CGHN_TRK_DEPTH=16
-f rtl/cghn.f
