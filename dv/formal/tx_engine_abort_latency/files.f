// ============================================================================
// files.f : abort latency proof, proof build
// ============================================================================
-f rtl/build_proof.f
+incdir+common
common/bhn_reset_env.sv
common/bhn_tx_credit_env.sv
common/bhn_abort_wait.sv
tx_engine_abort_latency.sv
