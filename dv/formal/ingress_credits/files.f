// ============================================================================
// files.f : ingress credit proof, proof build
// ============================================================================
-f rtl/build_proof.f
common/bhn_reset_env.sv
common/bhn_rx_credit_env.sv
ingress_credits.sv
