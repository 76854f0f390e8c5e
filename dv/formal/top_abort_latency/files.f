// ============================================================================
// files.f : abort latency proof, proof build
// ============================================================================
-f rtl/build_proof.f
bhn_top_env.sv
top_abort_latency.sv
