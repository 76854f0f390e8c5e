// ============================================================================
// tb_dir_pipe_proof_fmt1.sv : directory pipeline checks, proof build, format 1
// ============================================================================
module tb_dir_pipe_proof_fmt1;

  tb_dir_pipe #(
      .NUM_CORES  (4),
      .SETS       (2),
      .WAYS       (2),
      .SHARER_FMT (1),
      .TRACKERS   (4),
      .EVB_ENTRIES(2),
      .ACK_ENTRIES(2),
      .EVQ_ENTRIES(2),
      .DIR_BANKS  (1)
  ) u_bench ();

endmodule
