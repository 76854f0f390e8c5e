// ============================================================================
// tb_tx_proof.sv : transaction engine checks at the proof build's size
// ============================================================================
module tb_tx_proof;

  tb_tx #(.NUM_CORES(4)) u_bench ();

endmodule
