// ============================================================================
// files.f : one answer per request proof, proof build
// ============================================================================
-f rtl/build_proof.f
tracker_one_answer.sv
