// ============================================================================
// files.f : pipeline interlock proof, proof build
// ============================================================================
-f rtl/build_proof.f
+incdir+common
common/bhn_issue_history.sv
dir_pipe_interlock.sv
