// ============================================================================
// files.f : eviction race proof, proof build
// ============================================================================
-f rtl/build_proof.f
bhn_top_env.sv
top_evict_race.sv
