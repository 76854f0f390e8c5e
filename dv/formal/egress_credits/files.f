// ============================================================================
// files.f : egress credit proof, proof build
// ============================================================================
-f rtl/build_proof.f
egress_credits.sv
