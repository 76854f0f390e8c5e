// ============================================================================
// files.f : abort latency proof, proof build
// ============================================================================
-f common/bhn_top_env.f
common/bhn_abort_wait.sv
top_abort_latency.sv
