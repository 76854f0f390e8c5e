// ============================================================================
// files.f : abort latency proof, proof build
// ============================================================================
-f common/bhn_top_env.f
top_abort_latency.sv
