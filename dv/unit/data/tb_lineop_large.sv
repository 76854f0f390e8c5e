// ============================================================================
// tb_lineop_large.sv : line operation checks at the large build's sizes
// ============================================================================
module tb_lineop_large;

  tb_lineop #(
      .NUM_CORES  (64),
      .TRACKERS   (64),
      .EVB_ENTRIES(8),
      .WBB_LINES  (16),
      .DMA_ENTRIES(4),
      .OPS        (20)
  ) u_bench ();

endmodule
