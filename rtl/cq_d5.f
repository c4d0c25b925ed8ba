// =============================================================================
// cq_d5.f  Reduced build, MAX_DISTANCE 5
// =============================================================================
+define+CQ_MAX_DISTANCE=5
-f rtl/cq_files.f
