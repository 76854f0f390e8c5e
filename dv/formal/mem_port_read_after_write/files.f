// ============================================================================
// files.f : memory port read-after-write proof, proof build
// ============================================================================
-f rtl/build_proof.f
bhn_top_env.sv
mem_port_read_after_write.sv
