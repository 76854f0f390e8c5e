// ============================================================================
// tb_tracker.f : tracker testbench sources
// ============================================================================
+incdir+dv/unit/tracker
-f dv/unit/tracker/tracker_rtl.f
dv/unit/tracker/tb_tracker.sv
