// ============================================================================
// tb_tracker_lop.f : tracker line operation testbench sources
// ============================================================================
+incdir+dv/unit/tracker
-f dv/unit/tracker/tracker_rtl.f
rtl/checkers/bhn_tracker_send_chk.sv
dv/unit/tracker/tb_tracker_lop.sv
