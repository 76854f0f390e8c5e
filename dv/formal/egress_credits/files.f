// ============================================================================
// files.f : egress credit proof, proof build
// ============================================================================
-f rtl/build_proof.f
common/bhn_reset_env.sv
common/bhn_tx_credit_env.sv
egress_credits.sv
