// ============================================================================
// tb_tx_small.f : transaction engine testbench sources, small build
// ============================================================================
-f dv/unit/tx/tb_tx.f
dv/unit/tx/tb_tx_small.sv
