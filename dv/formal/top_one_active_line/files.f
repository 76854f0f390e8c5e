// ============================================================================
// files.f : one active holder proof, proof build
// ============================================================================
-f rtl/build_proof.f
bhn_top_env.sv
top_one_active_line.sv
