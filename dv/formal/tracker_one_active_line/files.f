// ============================================================================
// files.f : tracker one active holder proof, proof build
// ============================================================================
-f rtl/build_proof.f
+incdir+common
common/bhn_reset_env.sv
common/bhn_issue_history.sv
common/bhn_tracker_pipe_env.sv
tracker_one_active_line.sv
