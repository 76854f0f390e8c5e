// ============================================================================
// files.f : abort latency proof, proof build
// ============================================================================
-f rtl/build_proof.f
tx_engine_abort_latency.sv
