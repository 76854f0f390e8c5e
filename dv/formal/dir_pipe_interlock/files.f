// ============================================================================
// files.f : pipeline interlock proof, proof build
// ============================================================================
-f rtl/build_proof.f
dir_pipe_interlock.sv
