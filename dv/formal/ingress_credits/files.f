// ============================================================================
// files.f : ingress credit proof, proof build
// ============================================================================
-f rtl/build_proof.f
ingress_credits.sv
