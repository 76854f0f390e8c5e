// ============================================================================
// files.f : tracker one active holder proof, proof build
// ============================================================================
-f rtl/build_proof.f
tracker_one_active_line.sv
