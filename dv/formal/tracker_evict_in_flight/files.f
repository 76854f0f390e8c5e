// ============================================================================
// files.f : tracker eviction race proof, proof build
// ============================================================================
-f rtl/build_proof.f
tracker_evict_in_flight.sv
