// ============================================================================
// bhn_top_env.f : slice environment of the proofs, proof build
// ============================================================================
-f rtl/build_proof.f
+incdir+common
common/bhn_reset_env.sv
common/bhn_static_env.sv
common/bhn_rx_credit_env.sv
common/bhn_tx_credit_env.sv
common/bhn_axi_mem_env.sv
common/bhn_top_env.sv
