// ============================================================================
// tb_tx_small.sv : transaction engine checks at the small build's size
// ============================================================================
module tb_tx_small;

  tb_tx #(.NUM_CORES(16)) u_bench ();

endmodule
