// ============================================================================
// files.f : eviction race proof, proof build
// ============================================================================
-f common/bhn_top_env.f
top_evict_race.sv
