// ============================================================================
// files.f : pipeline interlock proof, proof build
// ============================================================================
-f rtl/build_proof.f
+incdir+common
dir_pipe_interlock.sv
