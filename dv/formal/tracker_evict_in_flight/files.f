// ============================================================================
// files.f : tracker eviction race proof, proof build
// ============================================================================
-f rtl/build_proof.f
common/bhn_reset_env.sv
common/bhn_issue_history.sv
common/bhn_tracker_pipe_env.sv
tracker_evict_in_flight.sv
