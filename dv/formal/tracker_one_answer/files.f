// ============================================================================
// files.f : one answer per request proof, proof build
// ============================================================================
-f rtl/build_proof.f
common/bhn_reset_env.sv
tracker_one_answer.sv
