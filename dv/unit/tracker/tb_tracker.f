// ============================================================================
// tb_tracker.f : tracker testbench sources
// ============================================================================
-f dv/unit/tracker/tracker_rtl.f
dv/unit/tracker/tb_tracker.sv
