// ============================================================================
// tb_scrubber_proof.sv : scrubber checks at the proof build's set count
// ============================================================================
module tb_scrubber_proof;

  tb_scrubber #(.SETS(2)) u_bench ();

endmodule
