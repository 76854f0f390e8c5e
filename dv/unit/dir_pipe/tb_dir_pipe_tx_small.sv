// ============================================================================
// tb_dir_pipe_tx_small.sv : transactional decisions at the small build
// ============================================================================
module tb_dir_pipe_tx_small;

  tb_dir_pipe_tx #(
      .NUM_CORES  (16),
      .SETS       (1024),
      .WAYS       (8),
      .SHARER_FMT (1),
      .TRACKERS   (24),
      .EVB_ENTRIES(4),
      .ACK_ENTRIES(8),
      .EVQ_ENTRIES(4),
      .DIR_BANKS  (4)
  ) u_bench ();

endmodule
