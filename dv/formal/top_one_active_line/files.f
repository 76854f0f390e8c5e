// ============================================================================
// files.f : one active holder proof, proof build
// ============================================================================
-f common/bhn_top_env.f
top_one_active_line.sv
