// ============================================================================
// tb_tx.f : transaction engine testbench sources
// ============================================================================
+incdir+rtl/include
+incdir+dv/unit/tx
rtl/bhn_tracker_arb.v
rtl/bhn_popcount.v
rtl/bhn_tx_record.v
rtl/bhn_tx_table.v
rtl/bhn_tx_rsp.v
rtl/bhn_tx_abort.v
rtl/bhn_tx_engine.v
rtl/checkers/bhn_tx_record_chk.sv
rtl/checkers/bhn_tx_engine_chk.sv
dv/unit/tx/tb_tx.sv
