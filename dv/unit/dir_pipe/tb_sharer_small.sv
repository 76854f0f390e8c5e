// ============================================================================
// tb_sharer_small.sv : sharer encoding checks at the small build's format
// ============================================================================
module tb_sharer_small;

  tb_sharer #(
      .NUM_CORES (16),
      .SHARER_FMT(1),
      .TAG_W     (29)
  ) u_bench ();

endmodule
