// ============================================================================
// files.f : memory port read-after-write proof, proof build
// ============================================================================
-f rtl/build_proof.f
+incdir+common
common/bhn_reset_env.sv
common/bhn_static_env.sv
common/bhn_axi_mem_env.sv
mem_port_read_after_write.sv
