// ============================================================================
// tb_lineop_proof.sv : line operation checks at the proof build's sizes
// ============================================================================
module tb_lineop_proof;

  tb_lineop #(
      .NUM_CORES  (4),
      .TRACKERS   (4),
      .EVB_ENTRIES(2),
      .WBB_LINES  (2),
      .DMA_ENTRIES(2),
      .OPS        (80)
  ) u_bench ();

endmodule
