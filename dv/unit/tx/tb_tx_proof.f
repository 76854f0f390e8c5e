// ============================================================================
// tb_tx_proof.f : transaction engine testbench sources, proof build
// ============================================================================
-f dv/unit/tx/tb_tx.f
dv/unit/tx/tb_tx_proof.sv
