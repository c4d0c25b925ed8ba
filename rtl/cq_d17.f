// =============================================================================
// cq_d17.f  Full-size build, MAX_DISTANCE 17
// =============================================================================
+define+CQ_MAX_DISTANCE=17
-f rtl/cq_files.f
